// Test chosen by +TEST=<name>; aoa_system has a top of its own

`include "sfu_aoa_tests_accuracy.svh"
`include "sfu_aoa_tests_edges.svh"

function automatic sfu_aoa_test_base sfu_aoa_test_create(string name, sfu_aoa_env env);
  sfu_aoa_test_los los;
  sfu_aoa_test_two_path two_path;
  sfu_aoa_test_ppm ppm;
  sfu_aoa_test_marker marker;
  sfu_aoa_test_time_wrap time_wrap;
  sfu_aoa_test_latency latency;
  sfu_aoa_test_calibration calibration;
  sfu_aoa_test_status status;
  sfu_aoa_test_fifo fifo;
  sfu_aoa_test_code_guard code_guard;
  sfu_aoa_test_guard_handover guard_handover;
  sfu_aoa_test_resets resets;
  sfu_aoa_test_regs regs;
  sfu_aoa_test_back_to_back back_to_back;
  sfu_aoa_test_random random;
  case (name)
    "aoa_los": begin
      los = new(env);
      return los;
    end
    "aoa_two_path": begin
      two_path = new(env);
      return two_path;
    end
    "aoa_ppm": begin
      ppm = new(env);
      return ppm;
    end
    "aoa_marker": begin
      marker = new(env);
      return marker;
    end
    "aoa_time_wrap": begin
      time_wrap = new(env);
      return time_wrap;
    end
    "aoa_latency": begin
      latency = new(env);
      return latency;
    end
    "aoa_calibration": begin
      calibration = new(env);
      return calibration;
    end
    "aoa_status": begin
      status = new(env);
      return status;
    end
    "aoa_fifo": begin
      fifo = new(env);
      return fifo;
    end
    "aoa_code_guard": begin
      code_guard = new(env);
      return code_guard;
    end
    "aoa_guard_handover": begin
      guard_handover = new(env);
      return guard_handover;
    end
    "aoa_resets": begin
      resets = new(env);
      return resets;
    end
    "aoa_regs": begin
      regs = new(env);
      return regs;
    end
    "aoa_back_to_back": begin
      back_to_back = new(env);
      return back_to_back;
    end
    "aoa_random": begin
      random = new(env);
      return random;
    end
    "aoa_accuracy": begin
      sfu_aoa_test_accuracy accuracy = new(env);
      return accuracy;
    end
    "aoa_edges": begin
      sfu_aoa_test_edges edges = new(env);
      return edges;
    end
    "aoa_carrier": begin
      sfu_aoa_test_carrier carrier = new(env);
      return carrier;
    end
    default: return null;
  endcase
endfunction
