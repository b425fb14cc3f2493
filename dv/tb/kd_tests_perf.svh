// TEST SELECTION
function automatic kd_test_base create_test_perf(string name, kd_env env);
  case (name)
    default: return create_test_recovery(name, env);
  endcase
endfunction
