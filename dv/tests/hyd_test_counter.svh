// Statistics counters and error events

function automatic hyd_test_base create_counter_test(string name, hyd_env env);
  case (name)
    default: return create_mutant_test(name, env);
  endcase
endfunction
