// Tests that separate mutants from the design

function automatic hyd_test_base create_mutant_test(string name, hyd_env env);
  case (name)
    default: return create_queue_model_test(name, env);
  endcase
endfunction
