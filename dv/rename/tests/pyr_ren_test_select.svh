// Test selection by name

function automatic pyr_ren_test_base pyr_ren_create_test(string name, pyr_ren_env env);
  case (name)
    "random": begin
      pyr_ren_test_random test = new(env);
      return test;
    end
    "random_flush": begin
      pyr_ren_test_random_flush test = new(env);
      return test;
    end
    "reset_traffic": begin
      pyr_ren_test_reset_traffic test = new(env);
      return test;
    end
    "reset_busy": begin
      pyr_ren_test_reset_busy test = new(env);
      return test;
    end
    "ckpt_retake": begin
      pyr_ren_test_ckpt_retake test = new(env);
      return test;
    end
    "throughput": begin
      pyr_ren_test_throughput test = new(env);
      return test;
    end
    "downstream_stall": begin
      pyr_ren_test_downstream_stall test = new(env);
      return test;
    end
    "recover_bound": begin
      pyr_ren_test_recover_bound test = new(env);
      return test;
    end
    "flush_ckpt_edges": begin
      pyr_ren_test_flush_ckpt_edges test = new(env);
      return test;
    end
    "flush_commit_rename": begin
      pyr_ren_test_flush_commit_rename test = new(env);
      return test;
    end
    "flush_nested": begin
      pyr_ren_test_flush_nested test = new(env);
      return test;
    end
    "flush_all_threads": begin
      pyr_ren_test_flush_all_threads test = new(env);
      return test;
    end
    "chain_one_reg": begin
      pyr_ren_test_chain_one_reg test = new(env);
      return test;
    end
    "dest_repeat": begin
      pyr_ren_test_dest_repeat test = new(env);
      return test;
    end
    "src_own_dest": begin
      pyr_ren_test_src_own_dest test = new(env);
      return test;
    end
    "free_empty_refill": begin
      pyr_ren_test_free_empty_refill test = new(env);
      return test;
    end
    "rob_wrap": begin
      pyr_ren_test_rob_wrap test = new(env);
      return test;
    end
    "read_before_write": begin
      pyr_ren_test_read_before_write test = new(env);
      return test;
    end
    "protocol_errors": begin
      pyr_ren_test_protocol_errors test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
