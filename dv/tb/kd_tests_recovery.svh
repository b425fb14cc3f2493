// TEST SELECTION
function automatic kd_test_base create_test_recovery(string name, kd_env env);
  case (name)
    default: return null;
  endcase
endfunction
