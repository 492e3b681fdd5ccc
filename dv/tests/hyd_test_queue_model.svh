// Counterexamples of the wait-queue and parking rules of the protocol models

function automatic hyd_test_base create_queue_model_test(string name, hyd_env env);
  case (name)
    default: return null;
  endcase
endfunction
