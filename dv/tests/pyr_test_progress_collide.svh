// Three threads collide with a fourth thread's oldest ready micro-op

class pyr_test_progress_collide extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    int victim = cfg.threads - 1;
    int bound = progress_bound();
    pyr_uop target;
    int ready;
    int limit;
    int waited;

    if (cfg.threads < 4) begin
      fail("this scenario needs four threads");
      return;
    end

    // Queue older colliders, then the target behind its own gate
    collide_prepare(bank, victim);
    target = make(victim, ALU, gates[victim].dest_tag, flood_tags[victim][0]);
    dispatch({target});
    phase(
        $sformatf(
        "target t%0d rob 0x%0h queued behind %0d colliders", victim, target.rob, 5 * cfg.issue_width
        ));

    // Keep younger colliders coming until the target issues
    collide_start(victim);
    limit = now() + 4 * bound + 100;
    while (!target.issued && now() < limit) wait_cycles(1);
    phase($sformatf(
          "target issued at %0d, stopping after %0d colliding groups",
          target.issue_cycle,
          flood_groups
          ));
    stop_flood();
    settle("progress_collide", 3000);

    ready  = fill_write_cycle(gates[victim]) - FILL_LEAD;
    waited = target.issue_cycle - ready;
    reached(gates[victim].completed && ready > 0, $sformatf("target ready from %0d", ready));
    reached(events("guard", ready, target.issue_cycle) > 0, $sformatf(
            "progress guard held select for %0d cycles while the target waited",
            events(
                "guard", ready, target.issue_cycle
            )
            ));
    expect_that(target.issued && waited <= bound, $sformatf(
                "target reached its issue port %0d cycles after it was ready, bound %0d (%s)",
                waited,
                bound,
                where(
                    target
                )
                ));
    phase($sformatf(
          "while it waited: %0d selected, %0d read kills, %0d following-group kills",
          events(
              "selected", ready, target.issue_cycle
          ),
          events(
              "read", ready, target.issue_cycle
          ),
          events(
              "group", ready, target.issue_cycle
          )
          ));
  endtask
endclass
