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
    "ckpt_retake": begin
      pyr_ren_test_ckpt_retake test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
