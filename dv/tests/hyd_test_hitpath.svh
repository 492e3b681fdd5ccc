// Hit path under load: request entries, wait queue, oldest-first service

function automatic hyd_test_base create_hitpath_test(string name, hyd_env env);
  case (name)
    default: return create_counter_test(name, env);
  endcase
endfunction
