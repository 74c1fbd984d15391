// Top-level host port tests

// Returns the host test of that name, or null when there is none
function automatic ppy_tb_test make_host_test(string name, ppy_tb_env env);
  case (name)
    default: return null;
  endcase
endfunction
