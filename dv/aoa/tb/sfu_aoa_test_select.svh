// Test chosen by +TEST=<name>

function automatic sfu_aoa_test_base sfu_aoa_test_create(string name, sfu_aoa_env env);
  sfu_aoa_test_los los;
  case (name)
    "aoa_los": begin
      los = new(env);
      return los;
    end
    default: return null;
  endcase
endfunction
