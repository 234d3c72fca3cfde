// One ten-word result entry

class sfu_aoa_entry;
  bit [31:0] words[AOA_WORDS];

  function new();
    foreach (words[w]) words[w] = 0;
  endfunction

  function sfu_aoa_entry copy();
    sfu_aoa_entry other;
    other = new();
    other.words = words;
    return other;
  endfunction

  // fields
  function bit [3:0] status();
    return words[0][3:0];
  endfunction

  function bit [7:0] tag();
    return words[0][15:8];
  endfunction

  function int periods();
    return int'(words[0][26:16]);
  endfunction

  function int angle();
    return int'($signed(words[1][15:0]));
  endfunction

  function int cal_phase();
    return int'($signed(words[1][31:16]));
  endfunction

  function int raw_phase();
    return int'(words[2][15:0]);
  endfunction

  function int tap();
    return int'(words[2][21:16]);
  endfunction

  function longint path_time();
    return {words[2][31:24], words[3]};
  endfunction

  function int coherence();
    return int'(words[4][15:0]);
  endfunction

  function int ratio();
    return int'(words[4][31:16]);
  endfunction

  function longint energy();
    return {words[7][7:0], words[5]};
  endfunction

  function longint noise_floor();
    return {words[7][15:8], words[6]};
  endfunction

  function int slip_start();
    return int'(words[7][23:16]);
  endfunction

  function longint base_time();
    return {words[9][7:0], words[8]};
  endfunction

  function int drift();
    return int'($signed(words[9][31:8]));
  endfunction

  // bits the layout leaves unused
  function bit [31:0] unused_bits(int w);
    case (w)
      0: return words[0] & 32'hF800_00F0;
      2: return words[2] & 32'h00C0_0000;
      7: return words[7] & 32'hFF00_0000;
      default: return 0;
    endcase
  endfunction

  function bit is_error();
    return status() >= AOA_LOST_LOCK;
  endfunction

  // an entry with an angle: OK, FIRST_TAP, OUTSIDE_SPAN, or SATURATED with a path
  function bit has_angle();
    return status() == AOA_OK || status() == AOA_FIRST_TAP || status() == AOA_OUTSIDE_SPAN ||
        (status() == AOA_SATURATED && energy() != 0);
  endfunction

  function string sprint();
    if (is_error()) return $sformatf("%s tag=%0d", aoa_status_name(status()), tag());
    return $sformatf(
        "%s tag=%0d S=%0d angle=%0d psi=%0d raw=%0d k=%0d path=0x%010h C=%0d R=%0d E=%0d F=%0d se=%0d base=0x%010h d=%0d",
        aoa_status_name(status()),
        tag(),
        periods(),
        angle(),
        cal_phase(),
        raw_phase(),
        tap(),
        path_time(),
        coherence(),
        ratio(),
        energy(),
        noise_floor(),
        slip_start(),
        base_time(),
        drift()
    );
  endfunction

  // field names that differ from another entry
  function string diff(sfu_aoa_entry other);
    string text;
    text = "";
    if (status() != other.status()) text = {text, " status"};
    if (tag() != other.tag()) text = {text, " tag"};
    if (periods() != other.periods()) text = {text, " S"};
    if (angle() != other.angle()) text = {text, " angle"};
    if (cal_phase() != other.cal_phase()) text = {text, " psi"};
    if (raw_phase() != other.raw_phase()) text = {text, " raw"};
    if (tap() != other.tap()) text = {text, " tap"};
    if (path_time() != other.path_time()) text = {text, " path_time"};
    if (coherence() != other.coherence()) text = {text, " C"};
    if (ratio() != other.ratio()) text = {text, " R"};
    if (energy() != other.energy()) text = {text, " E"};
    if (noise_floor() != other.noise_floor()) text = {text, " F"};
    if (slip_start() != other.slip_start()) text = {text, " s_e"};
    if (base_time() != other.base_time()) text = {text, " base_time"};
    if (drift() != other.drift()) text = {text, " d"};
    for (int w = 0; w < AOA_WORDS; w++)
    if (unused_bits(w) != other.unused_bits(w)) text = {text, $sformatf(" unused%0d", w)};
    return text;
  endfunction
endclass
