Mutation testing
================

The mutants are deliberate test bugs. Each one is a single-line fault
planted in a copy of the RTL to show that some test notices it, and none of
them is ever applied to the design itself. The table in
``dv/mutants/mutants.tsv`` lists 68 of them. ``dv/mutants/draw.py`` draws
the lines at random, half from control logic and half from the datapath,
and gives each line the first fault operator that fits it. A unit's share
is drawn on its own, for example four lines of the FFT engine::

   python3 dv/mutants/draw.py --units fft --count 4 --test fft=fft_unit_256

The front end took three lines (``--units fe --count 3 --test fe=fe_unit``)
and the common wrappers two (``--units common --count 2``). The wrappers
have no testbench of their own, so each of their rows names a test that
exercises the module, either the divider pool bench or the RAM benches of
the front-end testbench.

The angle-of-arrival block took thirty lines (m41 to m70), fifteen of each
kind, on a seed of its own::

   python3 dv/mutants/draw.py --units aoa --count 30 --seed sfu-aoa

All of the block's units share ``rtl/aoa/``, so the test column was then set
by hand from the unit that holds each line: ``aoa_angle_unit`` for the angle
unit and its search, map and quality modules, ``aoa_cal_unit``,
``aoa_acq_n256`` for acquisition, ``aoa_taps_slips_n256`` for the tap
correlators, ``aoa_xprod_n256_w32`` for the cross products, ``aoa_fe_unit``
and ``aoa_host_unit``.

``dv/mutants/run.py`` copies the tree under ``build/mutants/<id>/``, applies
one fault and runs the test named in the table. A mutant is killed when that
test fails in simulation, through a failed check, an assertion or the
testbench's cycle watchdog. A build error or a wall-clock time-out does not
count.

The table was committed before the first run. A row leaves it only when its
fault does not build or its line is gone, and later draws only add rows.
Row m10 was removed because its line went with the ranging unit's own
divider, which the shared pool in ``rtl/common/sfu_div.v`` replaced. A
surviving mutant gets a new test or a proof that it cannot change any
output. At most two rows may be waived without such a proof.

Running the table
-----------------

The whole table is run with ``make mutants``, which calls::

   python3 dv/mutants/run.py

and one unit's rows with ``--units tsu``, for example. A candidate test can
be tried on a scratch copy of the table passed with ``--table``. A row whose
test column starts with ``equivalent:`` is run as its proof in
``dv/mutants/equiv/`` instead of a simulation, and ``run.py`` counts it as
proved only when the proof passes. The proofs can also be run alone::

   python3 dv/mutants/equiv/equiv.py m22 m25 m27 m30 m34 m36 m37 m39 m40 m48 m50 m51 m52 m56 m63 m70

No row is waived. The whole table was last run with ``make mutants`` before
m10 was removed and m32 to m40 were drawn, and gave 26 killed and 4 proved
equivalent. The new rows were then run with::

   python3 dv/mutants/run.py --units fft fe common --jobs 3

which gave 4 killed (m32, m33, m35 and m38) and 5 proved equivalent (m34,
m36, m37, m39 and m40).

The angle-of-arrival rows were first run with::

   python3 dv/mutants/run.py --units aoa --jobs 3

which gave 20 killed and 10 survivors (m48, m50, m51, m52, m56, m60, m62,
m63, m64 and m70). After the tests and proofs below, the same command gave::

   mutants: 23 killed, 0 survived, 0 did not build, 0 timed out, 0 lines gone, 7 of 7 proved equivalent, 0 waived

The seven proofs are those of m48, m50, m51, m52, m56, m63 and m70. Of the
68 rows, 52 were killed in their last run and 16 are proved equivalent.
The nine older proofs were run again with the changed ``equiv.py`` and all
pass.

The APB register file was later split into modules of their own files, and
the lines of m06 and m09 moved unchanged into ``sfu_host_apb_cmd.v`` and
``sfu_host_apb_decode.v``. The host and engine rows were then run again
with ``--units host fft``, which gave 10 killed and 2 proved equivalent
(m27 and m34).

When the code guard was made to cover the readout's hand-over claim, the
lines of m02, m03, m07, m14 and m27 moved down in ``sfu_host_readout.v``
with their text unchanged, and the table follows them. The host rows were
then run again with ``--units host``, which gave 7 killed and m27 proved
equivalent.

Mutants
-------

.. list-table::
   :header-rows: 1
   :widths: 5 22 26 26 8 13

   * - Id
     - Line
     - Original
     - Mutant
     - Kind
     - Caught by

   * - m01
     - ``rtl/acq/sfu_acq_ctrl.v:229``
     - ``acq_ctrl_restart <= 1'b1;``
     - ``acq_ctrl_restart <= 1'b0;``
     - control
     - ``acq_n256``

   * - m02
     - ``rtl/host/sfu_host_readout.v:260``
     - ``assign host_rdo_send_header = host_rdo_source_ready & host_rdo_valid & host_rdo_header;``
     - ``assign host_rdo_send_header = host_rdo_source_ready | host_rdo_valid & host_rdo_header;``
     - control
     - ``host_unit``

   * - m03
     - ``rtl/host/sfu_host_readout.v:253``
     - ``~host_rdo_request;``
     - ``host_rdo_request;``
     - control
     - ``host_unit``

   * - m04
     - ``rtl/tsu/sfu_tsu.v:737``
     - ``end else if (!tsu_rx_finish_s2 && !tsu_rx_abort) begin``
     - ``end else if (!tsu_rx_finish_s2 || !tsu_rx_abort) begin``
     - control
     - ``tsu_unit_256``

   * - m05
     - ``rtl/rng/sfu_rng.v:460``
     - ``if (rng_accept && rng_accept_ptr == k) begin``
     - ``if (rng_accept && rng_accept_ptr != k) begin``
     - control
     - ``rngtrk_unit_8``

   * - m06
     - ``rtl/host/sfu_host_apb_cmd.v:223``
     - ``host_code_commit <= host_apb_commit_write & host_apb_hit_code_commit;``
     - ``host_code_commit <= host_apb_commit_write | host_apb_hit_code_commit;``
     - control
     - ``host_unit``

   * - m07
     - ``rtl/host/sfu_host_readout.v:194``
     - ``assign host_readout_busy = host_rdo_active_needs_memory | host_rdo_next_needs_memory |``
     - ``assign host_readout_busy = host_rdo_active_needs_memory & host_rdo_next_needs_memory |``
     - control
     - ``host_unit``

   * - m08
     - ``rtl/tsu/sfu_tsu.v:510``
     - ``end else if (!tsu_tx_event) begin``
     - ``end else if (tsu_tx_event) begin``
     - control
     - ``tsu_unit_256``

   * - m09
     - ``rtl/host/sfu_host_apb_decode.v:275``
     - ``host_apb_hit_tx_time_hi <= (host_apb_setup_word == REG_TX_TIME_HI[APB_ADDR_W-1:2]);``
     - ``host_apb_hit_tx_time_hi <= (host_apb_setup_word != REG_TX_TIME_HI[APB_ADDR_W-1:2]);``
     - control
     - ``host_unit``

   * - m11
     - ``rtl/tsu/sfu_tsu.v:508``
     - ``tsu_tx_hold_valid <= 1'b1;``
     - ``tsu_tx_hold_valid <= 1'b0;``
     - control
     - ``tsu_unit_256``

   * - m12
     - ``rtl/host/sfu_host_fifo.v:268``
     - ``assign host_fifo_level = {{(8 - LEVEL_W) {1'b0}}, host_fifo_count};``
     - ``assign host_fifo_level = {{(8 - LEVEL_W) {1'b1}}, host_fifo_count};``
     - control
     - ``host_unit``

   * - m13
     - ``rtl/acq/sfu_acq_grid.v:181``
     - ``if (acq_residual_s1 > HALF_SAMPLE) begin``
     - ``if (acq_residual_s1 >= HALF_SAMPLE) begin``
     - control
     - ``acq_grid_n256``

   * - m14
     - ``rtl/host/sfu_host_readout.v:222``
     - ``assign host_rdo_truncated = host_rdo_cut_active | host_rdo_cut_next |``
     - ``assign host_rdo_truncated = host_rdo_cut_active & host_rdo_cut_next |``
     - control
     - ``host_unit``

   * - m15
     - ``rtl/acq/sfu_acq_grid.v:128``
     - ``acq_counting <= 1'b0;``
     - ``acq_counting <= 1'b1;``
     - control
     - ``acq_n256``

   * - m16
     - ``rtl/tsu/sfu_tsu.v:291``
     - ``{1'b0, tsu_now_cycle[CYCLE_LO_W-1:0]};``
     - ``{1'b1, tsu_now_cycle[CYCLE_LO_W-1:0]};``
     - data
     - ``tsu_unit_256``

   * - m17
     - ``rtl/fpd/sfu_fpd_interp_core.v:644``
     - ``fpd_interp_div_step <= INTERP_QUOT_W[DIV_STEP_W-1:0] - 1'b1;``
     - ``fpd_interp_div_step <= INTERP_QUOT_W[DIV_STEP_W-1:0] - 1'b0;``
     - data
     - ``fpd_interp_unit``

   * - m18
     - ``rtl/fpd/sfu_fpd_interp_core.v:487``
     - ``fpd_interp_searched <= 1'b0;``
     - ``fpd_interp_searched <= 1'b1;``
     - data
     - ``fpd_interp_unit``

   * - m19
     - ``rtl/acq/sfu_acq_ctrl.v:199``
     - ``acq_nco_clear <= 1'b0;``
     - ``acq_nco_clear <= 1'b1;``
     - data
     - ``acq_n512``

   * - m20
     - ``rtl/tsu/sfu_tsu.v:573``
     - ``assign tsu_rx_drift2_next = {{(DRIFT2_W - SYM_COUNT_W - 1) {1'b0}}, acq_marker_symbol, 1'b0} -``
     - ``assign tsu_rx_drift2_next = {{(DRIFT2_W - SYM_COUNT_W - 1) {1'b1}}, acq_marker_symbol, 1'b0} -``
     - data
     - ``tsu_unit_256``

   * - m21
     - ``rtl/tsu/sfu_tsu.v:646``
     - ``tsu_rx_path_seen <= 1'b1;``
     - ``tsu_rx_path_seen <= 1'b0;``
     - data
     - ``tsu_unit_256``

   * - m22
     - ``rtl/fpd/sfu_fpd_interp_core.v:455``
     - ``fpd_interp_edge_wait <= 1'b0;``
     - ``fpd_interp_edge_wait <= 1'b1;``
     - data
     - proved equivalent

   * - m23
     - ``rtl/rng/sfu_rng_mac.v:106``
     - ``assign digit_a = (i == DIGITS_A - 1) ? a_ext[A_BASE+i*DIGIT_W+:DIGIT_W+1] :``
     - ``assign digit_a = (i != DIGITS_A - 1) ? a_ext[A_BASE+i*DIGIT_W+:DIGIT_W+1] :``
     - data
     - ``rngtrk_unit_8``

   * - m24
     - ``rtl/trk/sfu_trk_loop.v:190``
     - ``{{(TRK_E_SUM_W - 2 * RANGE_W) {~loop_r_s[1][RANGE_W-1]}}, ~loop_r_s[1], {RANGE_W{1'b1}}},``
     - ``{{(TRK_E_SUM_W - 2 * RANGE_W) {~loop_r_s[1][RANGE_W-1]}}, ~loop_r_s[1], {RANGE_W{1'b0}}},``
     - data
     - ``rngtrk_unit_8``

   * - m25
     - ``rtl/acq/sfu_acq_ctrl.v:174``
     - ``acq_marker_seen <= 1'b0;``
     - ``acq_marker_seen <= 1'b1;``
     - data
     - proved equivalent

   * - m26
     - ``rtl/acq/sfu_acq_ctrl.v:231``
     - ``acq_nco_clear <= 1'b1;``
     - ``acq_nco_clear <= 1'b0;``
     - data
     - ``acq_n256``

   * - m27
     - ``rtl/host/sfu_host_readout.v:402``
     - ``m_axis_tlast <= 1'b0;``
     - ``m_axis_tlast <= 1'b1;``
     - data
     - proved equivalent

   * - m28
     - ``rtl/tsu/sfu_tsu_div.v:66``
     - ``assign tsu_div_fits = (tsu_div_trial >= {1'b0, tsu_div_divisor});``
     - ``assign tsu_div_fits = (tsu_div_trial > {1'b0, tsu_div_divisor});``
     - data
     - ``tsu_unit_256``

   * - m30
     - ``rtl/fpd/sfu_fpd.v:122``
     - ``fpd_first_read <= 1'b0;``
     - ``fpd_first_read <= 1'b1;``
     - data
     - proved equivalent

   * - m31
     - ``rtl/tsu/sfu_tsu_buffers.v:140``
     - ``tsu_lookup_tx3_hit <= tsu_txbuf_valid[rng_lookup_tx3_tag[TAG_INDEX_W-1:0]] &&``
     - ``tsu_lookup_tx3_hit <= tsu_txbuf_valid[rng_lookup_tx3_tag[TAG_INDEX_W-1:0]] ||``
     - control
     - ``tsu_unit_256``

   * - m32
     - ``rtl/fft/sfu_fft_bfly.v:502``
     - ``else clamp = {1'b0, value[CIR_W-1:0]};``
     - ``else clamp = {1'b1, value[CIR_W-1:0]};``
     - control
     - ``fft_unit_256``

   * - m33
     - ``rtl/fft/sfu_fft.v:349``
     - ``if (fft_code_index[1:0] == 2'b00) begin``
     - ``if (fft_code_index[1:0] != 2'b00) begin``
     - control
     - ``fft_unit_256``

   * - m34
     - ``rtl/fft/sfu_fft_seq.v:246``
     - ``fft_seq_spec <= 1'b0;``
     - ``fft_seq_spec <= 1'b1;``
     - data
     - proved equivalent

   * - m35
     - ``rtl/fft/sfu_fft_seq.v:389``
     - ``{BANKS{1'b0}};``
     - ``{BANKS{1'b1}};``
     - data
     - ``fft_unit_256``

   * - m36
     - ``rtl/fe/sfu_fe_dc.v:179``
     - ``fe_q1_s1 <= adc_valid ? adc_q1 : {ADC_W{1'b0}};``
     - ``fe_q1_s1 <= adc_valid ? adc_q1 : {ADC_W{1'b1}};``
     - control
     - proved equivalent

   * - m37
     - ``rtl/fe/sfu_fe_derotator.v:75``
     - ``else if (shifted < SAMPLE_MIN) saturate_rotation = SAMPLE_MIN[SAMPLE_W-1:0];``
     - ``else if (shifted <= SAMPLE_MIN) saturate_rotation = SAMPLE_MIN[SAMPLE_W-1:0];``
     - control
     - proved equivalent

   * - m38
     - ``rtl/fe/sfu_fe_dc.v:198``
     - ``fe_dc_select <= {{(DC_SHIFTS - 1) {1'b0}}, 1'b1} << cfg_dc_shift;``
     - ``fe_dc_select <= {{(DC_SHIFTS - 1) {1'b0}}, 1'b0} << cfg_dc_shift;``
     - data
     - ``fe_unit``

   * - m39
     - ``rtl/common/sfu_div_pool.v:133``
     - ``pool_done_tag = {TAG_W{1'b0}};``
     - ``pool_done_tag = {TAG_W{1'b1}};``
     - control
     - proved equivalent

   * - m40
     - ``rtl/common/sfu_ram_1r1w.v:63``
     - ``assign ram_wr_data = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wr_data};``
     - ``assign ram_wr_data = {{(PADDED_WIDTH - WIDTH) {1'b1}}, wr_data};``
     - data
     - proved equivalent

   * - m41
     - ``rtl/aoa/sfu_aoa_angle.v:337``
     - ``angle_norm_valid_s2 <= angle_norm_valid_s1 && !angle_abort;``
     - ``angle_norm_valid_s2 <= angle_norm_valid_s1 || !angle_abort;``
     - control
     - ``aoa_angle_unit``

   * - m42
     - ``rtl/aoa/sfu_aoa_angle_quality.v:189``
     - ``quality_done  <= 1'b1;``
     - ``quality_done  <= 1'b0;``
     - control
     - ``aoa_angle_unit``

   * - m43
     - ``rtl/aoa/sfu_aoa_taps.v:99``
     - ``taps_offset = taps_restart ? {LOG2N{1'b0}} : taps_next_offset;``
     - ``taps_offset = taps_restart ? {LOG2N{1'b1}} : taps_next_offset;``
     - control
     - ``aoa_taps_slips_n256``

   * - m44
     - ``rtl/aoa/sfu_aoa_host_fifo.v:122``
     - ``assign aoa_host_fifo_drop = aoa_result_push & aoa_host_fifo_full & ~host_fifo_flush &``
     - ``assign aoa_host_fifo_drop = aoa_result_push | aoa_host_fifo_full & ~host_fifo_flush &``
     - control
     - ``aoa_host_unit``

   * - m45
     - ``rtl/aoa/sfu_aoa_angle.v:333``
     - ``angle_norm_valid_s2 <= 1'b0;``
     - ``angle_norm_valid_s2 <= 1'b1;``
     - control
     - ``aoa_angle_unit``

   * - m46
     - ``rtl/aoa/sfu_aoa_host_apb.v:217``
     - ``assign aoa_host_code_guard = cfg_rx_enable | aoa_acq_busy;``
     - ``assign aoa_host_code_guard = cfg_rx_enable & aoa_acq_busy;``
     - control
     - ``aoa_host_unit``

   * - m47
     - ``rtl/aoa/sfu_aoa_acq_frame.v:366``
     - ``aoa_start_armed <= 1'b1;``
     - ``aoa_start_armed <= 1'b0;``
     - control
     - ``aoa_acq_n256``

   * - m48
     - ``rtl/aoa/sfu_aoa_angle_map.v:153``
     - ``map_valid <= map_abort ? {MAP_STAGES{1'b0}} : {map_valid[MAP_STAGES-2:0], map_start};``
     - ``map_valid <= map_abort ? {MAP_STAGES{1'b1}} : {map_valid[MAP_STAGES-2:0], map_start};``
     - control
     - proved equivalent

   * - m49
     - ``rtl/aoa/sfu_aoa_cal.v:201``
     - ``aoa_cal_count <= aoa_cal_count + 1'b1;``
     - ``aoa_cal_count <= aoa_cal_count + 1'b0;``
     - control
     - ``aoa_cal_unit``

   * - m50
     - ``rtl/aoa/sfu_aoa_xprod.v:464``
     - ``xprod_valid_s7 <= 1'b0;``
     - ``xprod_valid_s7 <= 1'b1;``
     - control
     - proved equivalent

   * - m51
     - ``rtl/aoa/sfu_aoa_fe.v:105``
     - ``if ($signed(value) > SAMPLE_MAX) saturate = SAMPLE_MAX[SAMPLE_W-1:0];``
     - ``if ($signed(value) >= SAMPLE_MAX) saturate = SAMPLE_MAX[SAMPLE_W-1:0];``
     - control
     - proved equivalent

   * - m52
     - ``rtl/aoa/sfu_aoa_angle.v:200``
     - ``angle_active <= 1'b0;``
     - ``angle_active <= 1'b1;``
     - control
     - proved equivalent

   * - m53
     - ``rtl/aoa/sfu_aoa_angle_quality.v:173``
     - ``quality_div_start <= 1'b1;``
     - ``quality_div_start <= 1'b0;``
     - control
     - ``aoa_angle_unit``

   * - m54
     - ``rtl/aoa/sfu_aoa_angle_search.v:178``
     - ``if (aoa_angle_rd_tap == {AOA_TAP_INDEX_W{1'b0}}) begin``
     - ``if (aoa_angle_rd_tap != {AOA_TAP_INDEX_W{1'b0}}) begin``
     - control
     - ``aoa_angle_unit``

   * - m55
     - ``rtl/aoa/sfu_aoa_acq_frame.v:383``
     - ``aoa_start_armed <= 1'b0;``
     - ``aoa_start_armed <= 1'b1;``
     - control
     - ``aoa_acq_n256``

   * - m56
     - ``rtl/aoa/sfu_aoa_acq_frame.v:284``
     - ``aoa_acq_judge_last <= 1'b0;``
     - ``aoa_acq_judge_last <= 1'b1;``
     - data
     - proved equivalent

   * - m57
     - ``rtl/aoa/sfu_aoa_acq_frame.v:365``
     - ``aoa_marker_seen <= 1'b0;``
     - ``aoa_marker_seen <= 1'b1;``
     - data
     - ``aoa_acq_n256``

   * - m58
     - ``rtl/aoa/sfu_aoa_xprod.v:440``
     - ``xprod_mul_x = xprod_wide_a_i - xprod_wide_a_q;``
     - ``xprod_mul_x = xprod_wide_a_i + xprod_wide_a_q;``
     - data
     - ``aoa_xprod_n256_w32``

   * - m59
     - ``rtl/aoa/sfu_aoa_host_fifo.v:239``
     - ``aoa_host_fifo_rdata = aoa_host_fifo_rdata |``
     - ``aoa_host_fifo_rdata = aoa_host_fifo_rdata &``
     - data
     - ``aoa_host_unit``

   * - m60
     - ``rtl/aoa/sfu_aoa_acq_frame.v:170``
     - ``.acq_add_carry(1'b1),``
     - ``.acq_add_carry(1'b0),``
     - data
     - ``aoa_acq_n256``

   * - m61
     - ``rtl/aoa/sfu_aoa_host_regs.v:397``
     - ``cfg_cfo_symbols <= (aoa_host_cfo_symbols_written == {AOA_ACQ_CFG0_CFO_SYMBOLS_W{1'b0}}) ?``
     - ``cfg_cfo_symbols <= (aoa_host_cfo_symbols_written != {AOA_ACQ_CFG0_CFO_SYMBOLS_W{1'b0}}) ?``
     - data
     - ``aoa_host_unit``

   * - m62
     - ``rtl/aoa/sfu_aoa_acq_marker.v:138``
     - ``{{(FE_ANGLE_W - 1) {1'b0}}, acq_cfo_step[ANGLE_LSB-1]};``
     - ``{{(FE_ANGLE_W - 1) {1'b1}}, acq_cfo_step[ANGLE_LSB-1]};``
     - data
     - ``aoa_acq_marker_n256``

   * - m63
     - ``rtl/aoa/sfu_aoa_angle_map.v:142``
     - ``{{(INTERP_W - PARTIAL_W) {map_low_s6[PARTIAL_W-1]}}, map_low_s6};``
     - ``{{(INTERP_W + PARTIAL_W) {map_low_s6[PARTIAL_W-1]}}, map_low_s6};``
     - data
     - proved equivalent

   * - m64
     - ``rtl/aoa/sfu_aoa_acq_marker.v:162``
     - ``aoa_rot_sin <= -aoa_cosine_ext;``
     - ``aoa_rot_sin <= +aoa_cosine_ext;``
     - data
     - ``aoa_acq_n1024``

   * - m65
     - ``rtl/aoa/sfu_aoa_host_regs.v:312``
     - ``{(AOA_APB_DATA_W - AOA_TABLE_VALUE_W) {1'b0}}, cfg_table[word*AOA_ANGLE_W+:AOA_ANGLE_W]``
     - ``{(AOA_APB_DATA_W - AOA_TABLE_VALUE_W) {1'b1}}, cfg_table[word*AOA_ANGLE_W+:AOA_ANGLE_W]``
     - data
     - ``aoa_host_unit``

   * - m66
     - ``rtl/aoa/sfu_aoa_taps.v:115``
     - ``taps_use1 = taps_run && !taps_skip;``
     - ``taps_use1 = taps_run || !taps_skip;``
     - data
     - ``aoa_taps_slips_n256``

   * - m67
     - ``rtl/aoa/sfu_aoa_xprod.v:548``
     - ``xprod_head[3*AOA_SUM_W+:AOA_SUM_W]) & xprod_keep;``
     - ``xprod_head[3*AOA_SUM_W+:AOA_SUM_W]) | xprod_keep;``
     - data
     - ``aoa_xprod_n256_w32``

   * - m68
     - ``rtl/aoa/sfu_aoa_angle_quality.v:358``
     - ``quality_sum_low_s4 <= {1'b0, quality_x_square_s3[HALF_SQUARE_W-1:0]} +``
     - ``quality_sum_low_s4 <= {1'b0, quality_x_square_s3[HALF_SQUARE_W-1:0]} -``
     - data
     - ``aoa_angle_unit``

   * - m69
     - ``rtl/aoa/sfu_aoa_host_regs.v:365``
     - ``cfg_rx_enable <= 1'b0;``
     - ``cfg_rx_enable <= 1'b1;``
     - data
     - ``aoa_host_unit``

   * - m70
     - ``rtl/aoa/sfu_aoa_angle.v:206``
     - ``angle_saturated <= 1'b0;``
     - ``angle_saturated <= 1'b1;``
     - data
     - proved equivalent

Added tests
-----------

Four survivors led to new checks:

* The TSU testbench has a cycle watchdog (2,000,000 cycles, ``+MAX_CYCLES``
  overrides it), so a hang such as m21's ends as a failure in simulation.
* The TSU testbench sends a TX request in the cycle of an abort and in the
  cycle of the payload strobe. Both must be refused as busy, and the busy
  result must follow the frame's own result one cycle later from the hold
  register (m08, m11). Its model now takes a request against the state at
  the start of the cycle, as the TSU document describes. It also ends an
  error frame in the cycle before a receive reset and in the cycle before a
  detector result, so the error result must wait in the hold register
  (m04).
* The acquisition testbench checks that ``acq_nco_clear`` pulses when the
  search restarts after an abort by receive reset, suspension or disable
  (m26).
* A new testbench of the read grid (``dv/unit/acq/tb_acq_grid.sv``, runs
  ``acq_grid_n256`` and ``acq_grid_n1024``) drives the carrier step and the
  drift ratio directly and checks Kused, the slip sum and the number of
  drops and repeats against the slip rule. A drift of exactly 2^17 puts the
  residual on ±2^23 at symbol 64, where the rule slips only one symbol
  later (m13). The acquisition testbench cannot reach such a tie, because
  its steps come from a noisy carrier estimate.

m19 is caught by the existing run ``acq_n512``, and m31, drawn in place of
the trk row that did not build, by ``tsu_unit_256``.

Of the angle-of-arrival rows, three survivors could change an output:

* The acquisition testbench of the block has a frame whose drift estimate
  is forced to exactly 2^16 N/256 at the input of the frame unit, sent at
  the matching 15.26 ppm. The residual then sits on −2^23 at the
  2^23/d-th boundary after s_e, where the rule slips one boundary later,
  and the frame runs long enough to pass it. m60 drops the carry of the
  residual's subtraction, which takes one more unit off e at every
  boundary, so it slips one boundary early (``aoa_acq_n256``). A noisy
  carrier estimate never lands on such a drift, so the frames of known
  ppm could not reach the tie.
* A new testbench of the drift and marker unit alone
  (``dv/aoa/unit/acq/tb_aoa_acq_marker.sv``, runs ``aoa_acq_marker_n256``,
  ``_n512`` and ``_n1024``) drives the carrier step, the drift ratio and the
  products c(j)·conj(c(j−1)) with their limits. It checks d against
  (step·R) >> (20 − log2 N) exactly, and each decision against the exact
  marker test with the real step, for steps in every quadrant, on the
  rounding edges of 2^-10 turn and at random. The unit rounds the step to
  2^-10 turn and reads a table of round(2^11 sin), which can move the test
  by 0.34 % of \|c(j)·conj(c(j−1))\|, so a decision closer to zero than that
  is not checked. Sixteen products of each estimate lie 0.40 % to 0.75 % of
  their magnitude either side of zero. m62 turns the rounding into a step
  two table entries (0.7 degrees) short, which moves about half of them
  across.
* m64 flips the sine of a step in the fourth quadrant, a carrier that turns
  back by up to a quarter turn a symbol. The existing run
  ``aoa_acq_n1024`` has such frames at −20 ppm (−0.84 rad a symbol) and
  misses their markers. At N = 256 the carrier turns by at most 0.21 rad a
  symbol, and twice that error still leaves every marker decision right.

Proved equivalent
-----------------

Each of these faults changes only the value a register takes in reset.
Such a fault cannot reach an output when every read of the register comes
after a write since reset. The property file of each row adds a flag that is
set where the RTL writes the register and asserts that the flag is set
wherever the register is read. The proof runs on the original module with
reset held in the first cycle, and the flag makes the property inductive. A
deliberately false variant of the m22, m25 and m34 properties fails, so
the proofs are not vacuous.

* m22: ``fpd_interp_edge_wait`` is read only together with ``fpd_interp_mag_valid``.
  Every ``fpd_interp_mag_valid`` comes down the reset valid pipeline from an
  ``fpd_interp_valid_s3``, which sets the register.
* m25: ``acq_marker_seen`` is read only in the estimate and accumulate states
  (``acq_ctrl_track``, the timeout and lost-lock terms and the marker branch).
  The only way into the estimate state is the detection branch of the
  search state, which clears it.
* m27: ``m_axis_tlast`` is only an output. It is written in every cycle in
  which the stream register can load, which is the only time
  ``m_axis_tvalid`` can rise, so it is defined whenever ``m_axis_tvalid`` is
  high. AXI4-Stream ignores ``tlast`` while ``tvalid`` is low, and the
  interface specification requires only ``m_axis_tvalid`` to be low in
  reset. This row is equivalent at the stream port, not bit for bit.
* m30: ``fpd_first_read`` is read only in the search state, which is
  entered only from the threshold branch that sets it.
* m34: ``fft_seq_spec`` is written by every start of a frame or spectrum run.
  It is read while ``fft_seq_run`` is set, which only a start sets, and
  through the write delay in ``fft_wr_frame_s9``. Both ``sfu_fft`` and its
  checker take that flag only together with ``fft_wr_en_s9``, so the
  property delays the flag beside ``fft_delay_spec`` (held in an abort like
  the RTL's own delay) and asserts it wherever ``fft_wr_en_s9`` is set.
* m50: ``xprod_valid_s7`` of every lane is read only with
  ``xprod_window_update_s7`` or ``xprod_noise_update_s7``. Both come from
  ``xprod_tag_s7``, which is still zero in the first cycle after reset, the
  only cycle in which the fault shows.
* m52: ``angle_active`` is read only in ``angle_ready``, where it counts
  only with ``angle_searched``. A search runs only after
  ``aoa_xprod_done``, and every ``aoa_xprod_done``, abort and push writes
  the register.
* m56: ``aoa_acq_judge_last`` leaves acquisition for the product unit,
  which takes it only with ``aoa_acq_judge``. The branch that raises
  ``aoa_acq_judge`` also writes it. Like m27, this row is equivalent at the
  unit's port, where the value is read, and the block has no port for it.
* m70: ``angle_saturated`` reaches only the frame entry, which is taken
  only on ``angle_push_frame``. That needs ``angle_active``, and the branch
  that sets ``angle_active`` also writes ``angle_saturated``.

A variant of each of the m50, m52, m56 and m70 properties that asserts the
read never happens fails, so the read is reachable in every case.

m48 is proved in the unit around its module, which ``m48.module`` names
(``sfu_aoa_angle``), with the cut points of ``m48.cut``. On an abort the fault fills
``map_valid`` with ones instead of zeros, so the map unit sends seven more
``map_done`` pulses with stale values, and ``angle_have_map`` can be set
before the next frame has a phase. The stale pulses come in the eight
cycles after the abort, and a real ``map_done`` comes nine or more cycles
after it, so the map values of a pushed entry are the same in both. A
frame with a path is pushed only with ``angle_have_quality`` as well, so
the early flag changes nothing if the quality result never comes before
the frame's own map result. The property of ``sfu_aoa_angle`` asserts
exactly that (``angle_have_quality`` implies ``angle_have_map``), together
with the invariant that makes it inductive: the divider, the CORDIC, the
map and the quality sequencer follow the cycle count from
``angle_norm_valid_s3`` step for step, and everything is idle or draining
between frames. In the real unit the map result comes 23 cycles after
``angle_norm_valid_s3`` and the quality result 47. The proof takes two
facts of the block as assumptions about an ``aoa_xprod_done`` outside an
abort cycle: it never comes while a frame is active, and it comes at least
127 cycles after the last push or abort, because the next frame's period 0
cannot start before the push and a period lasts N/2 cycles. A done can meet
a receive-path reset, or the aborted end in the cycle after it, and the
unit ignores a done in an abort cycle. The search's mark and the
calibration's CORDIC request are cut to free values, which only adds
behaviour. The property names signals inside the submodules, so a proof
in the unit around a module reads the sources with the slang front end. It runs at N = 256 with
W = 16, N = 1,024 with W = 32 and N = 512 with W = 64, in one to three
minutes each. Variants that assert the reverse implication, or that a
quality result never comes, fail.

m39 changes the default of the divider pool's read mux, which is seen only
when ``pool_done_ptr`` matches no divider. Its property asserts that the
pointer never passes ``LAST_INDEX``, with the parameters of ``div_pool_rng``
and ``div_pool_trk`` (3 and 5 dividers). The pointer wraps at the last
divider, so some loop iteration always overrides the default. A false
variant that asserts the pointer stays below ``LAST_INDEX`` fails for both
sets.

The remaining faults are proved with a miter. ``equiv.py`` builds the
original module and the mutated one, feeds them the same inputs, holds reset
in the first cycle and asserts that every output matches in every cycle. It
first tries register correspondence. That step matches every signal of the
two copies by name, except the ones listed in the row's ``<id>.blacklist``,
and proves by induction that the matched signals stay equal once they have
agreed for four cycles. A bounded run of the miter from reset, with every
matched signal exposed, checks those first cycles. Both steps take an
undefined value as zero in both copies, because the scratch variables of
functions would otherwise be compared as two different free values. When the
correspondence fails, the miter is proved unbounded by property-directed
reachability. Registers without reset, including the RAM words, start at
zero in both copies, and parameter sets come from the row's ``<id>.params``
file. A false variant of m37 (saturating at ``SAMPLE_MIN + 1``) leaves 12
signal pairs of the derotator unproven in the correspondence.

* m36: an invalid sample now leaves all ones in ``fe_q1_s1`` instead of
  zero. The register reaches the Q pair mean and ``fe_q1_s2``. The mean
  only enters the DC estimate with ``fe_valid_s2``, one cycle after the same
  sample's ``fe_valid_s1``, and ``fe_q1_s2`` loads from it only with
  ``fe_valid_s1``. The blacklist holds ``fe_q1_s1`` and the Q mean signals
  up to ``fe_dc_next_q``, which differ for an invalid sample, and the
  correspondence proves that every other signal of ``sfu_fe_dc`` and its
  outputs match.
* m37: the derotator's saturation now also catches a value of exactly
  ``SAMPLE_MIN``, which it returns unchanged. Register correspondence proves
  it without a blacklist.
* m51: the angle-of-arrival front end's saturation now also catches a
  value of exactly ``SAMPLE_MAX``, which it returns unchanged. Register
  correspondence proves it without a blacklist. A false variant that
  saturates from ``SAMPLE_MAX − 1`` leaves 16 signal pairs unproven.
* m63: the sign extension of ``map_low_s6`` is made ``2·PARTIAL_W`` bits
  wider, but the sum is cut back to ``INTERP_W`` bits, whose low end is the
  same extension. Register correspondence proves it without a blacklist.
  A false variant that extends with zeros leaves 5 signal pairs unproven.
* m40: the padding bits of the last register-file slice are written but
  never read back, since ``rd_data`` takes only the low ``WIDTH`` bits. The
  fault exists only with ``SFU_ASAP7_MACROS``, and the two runs that define
  it (``fe_unit_macros`` and ``exchange_basic_default_macros``) cannot see
  bits that are never read.
  The miter runs with the macro models at the shapes of the engine's and
  the accumulator's banks at N = 1,024 (64x48 and 64x40, one slice each),
  about two minutes each. A two-slice shape (128x70) also passed once but
  took about 19 minutes, too long for every run of the table, so it is not
  in the set. RAMs that are kept in flops do not build the fault line.
