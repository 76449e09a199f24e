// Test selection by name

function automatic pyr_test_base pyr_create_test(string name, pyr_tb_env env);
  case (name)
    "random": begin
      pyr_test_random test = new(env);
      return test;
    end
    "random_flush": begin
      pyr_test_random_flush test = new(env);
      return test;
    end
    "random_hot": begin
      pyr_test_random_hot test = new(env);
      return test;
    end
    "reset_traffic": begin
      pyr_test_reset_traffic test = new(env);
      return test;
    end
    "throughput": begin
      pyr_test_throughput test = new(env);
      return test;
    end
    "throughput_random_dest": begin
      pyr_test_throughput_random_dest test = new(env);
      return test;
    end
    default: return pyr_directed_test(name, env);
  endcase
endfunction
