
  // The fault fills map_valid with ones on an abort, so the map unit gives
  // seven map_done pulses with stale values and angle_have_map can be set
  // before a frame starts. A real map_done comes at least nine cycles after
  // an abort, after the stale ones, so the frame entry is the same as long as
  // the quality result never comes before the frame's own map_done.
  //
  // The product unit gives one aoa_xprod_done a frame, and the next frame's
  // done comes after that frame's period 0, which cannot start before the
  // push or abort. That leaves at least a symbol, 128 cycles at N = 256. A
  // done can meet a receive-path reset or the aborted end that follows it,
  // and the unit ignores a done in an abort cycle.

  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (!rst_n);

  // cycles since the last abort or push
  reg [6:0] settled;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 7'd127;
    else if (angle_abort || angle_push_frame) settled <= 7'd0;
    else if (settled != 7'd127) settled <= settled + 7'd1;
  end

  always @* if (rst_n && aoa_xprod_done && !angle_abort) assume (!angle_active && settled == 7'd127);

  // the frame's path computation, from angle_norm_valid_s3, and its age
  reg live;
  reg [6:0] age;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
      age  <= 7'd0;
    end else if (angle_abort || angle_push_frame) begin
      live <= 1'b0;
      age  <= 7'd0;
    end else if (angle_norm_valid_s3) begin
      live <= 1'b1;
      age  <= 7'd1;
    end else if (live && age != 7'd127) begin
      age <= age + 7'd1;
    end
  end

  localparam [1:0] QUALITY_IDLE = 2'd0;
  localparam [1:0] QUALITY_PREPARE = 2'd1;
  localparam [1:0] QUALITY_RATIO = 2'd2;
  localparam [1:0] QUALITY_COHERENCE = 2'd3;

  wire [1:0] quality_state = u_quality.quality_state;
  wire div_running = u_quality.u_div.div_running;
  wire div_done = u_quality.u_div.div_done;
  wire [4:0] div_count = {u_quality.u_div.div_step, u_quality.u_div.div_phase};
  wire [14:0] angle_items;
  wire search_busy = u_search.search_rd_scan || (|u_search.search_scan_valid) ||
      u_search.search_rd_path || u_search.search_port_scan || u_search.search_port_path ||
      search_done;
  wire quality_busy = (quality_state != QUALITY_IDLE) || u_quality.quality_valid_s1 ||
      u_quality.quality_valid_s2 || u_quality.quality_div_start || quality_done;
  wire map_busy = (|u_map.map_valid) || map_done;
  wire norm_busy = angle_norm_valid_s1 || angle_norm_valid_s2 || angle_norm_valid_s3;

  genvar stage;
  generate
    for (stage = 0; stage < 15; stage = stage + 1) begin : g_item
      assign angle_items[stage] = u_cordic.cordic_valid_s[stage] &&
          (u_cordic.cordic_tag_s[stage] == CORDIC_FROM_ANGLE);
    end
  endgenerate

  integer k;
  always @* begin
    if (rst_n) begin
      // the result
      if (angle_have_quality) assert (angle_have_map);

      // between frames, with what an abort leaves draining
      assert (u_quality.u_div.div_step <= 4'd10);
      if (angle_active) assert (settled == 7'd127);
      if (!angle_active) begin
        assert (!angle_searched && !angle_wait_phase && !angle_have_map && !angle_have_quality);
        assert (!norm_busy && !quality_busy && !map_busy && !search_busy && !live);
        if (div_running) assert (settled <= {2'b00, div_count});
        if (div_done) assert (settled <= 7'd20);
        for (k = 0; k < 15; k = k + 1) if (angle_items[k]) assert (settled <= k);
      end

      // a frame up to its path computation
      if (angle_active && !live) begin
        assert (!angle_wait_phase && !angle_have_map && !angle_have_quality);
        assert (!quality_busy && !map_busy && !div_running && !div_done && angle_items == 15'd0);
        if (!angle_searched) assert (!norm_busy);
        if (angle_searched) assert (!search_busy);
        if (angle_searched && !angle_found) assert (!norm_busy);
        if (angle_searched && angle_found) begin
          assert (angle_norm_valid_s1 + angle_norm_valid_s2 + angle_norm_valid_s3 == 2'd1);
        end
      end

      // the path computation, cycle by cycle from its age
      if (live) begin
        assert (angle_active && angle_searched && angle_found && !search_busy && !norm_busy);
        assert (age != 7'd0);
        assert (u_quality.quality_valid_s1 == (age == 7'd1));
        assert (u_quality.quality_valid_s2 == (age == 7'd2));
        assert ((quality_state == QUALITY_PREPARE) == (age <= 7'd2));
        assert ((quality_state == QUALITY_RATIO) == (age >= 7'd3 && age <= 7'd24));
        assert ((quality_state == QUALITY_COHERENCE) == (age >= 7'd25 && age <= 7'd46));
        assert (u_quality.quality_div_start == (age == 7'd3 || age == 7'd25));
        assert (div_running == ((age >= 7'd4 && age <= 7'd23) || (age >= 7'd26 && age <= 7'd45)));
        if (age >= 7'd4 && age <= 7'd23) assert ({2'b00, div_count} == age - 7'd4);
        if (age >= 7'd26 && age <= 7'd45) assert ({2'b00, div_count} == age - 7'd26);
        assert (div_done == (age == 7'd24 || age == 7'd46));
        assert (quality_done == (age == 7'd47));
        assert (angle_have_quality == (age >= 7'd48));
        for (k = 0; k < 15; k = k + 1) assert (angle_items[k] == (age == k + 1));
        assert (angle_wait_phase == (age <= 7'd15));
        for (k = 0; k < 7; k = k + 1) assert (u_map.map_valid[k] == (age == k + 16));
        assert (map_done == (age == 7'd23));
        assert (angle_have_map == (age >= 7'd24));
      end
    end
  end
