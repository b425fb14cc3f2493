// TEST SELECTION
function automatic kd_test_base create_test_alloc(string name, kd_env env);
  case (name)
    default: return create_test_perf(name, env);
  endcase
endfunction
