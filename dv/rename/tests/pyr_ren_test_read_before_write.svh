// Reads of registers never written since reset

class pyr_ren_test_read_before_write extends pyr_ren_test_directed;
  localparam int FIRST = 9;
  localparam int HELD = 10;

  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  // Take a one-slot reader and check its source against the expected tag
  task read(int thread, int areg, int tag, bit ready, string what, output pyr_ren_group g);
    pyr_ren_shown seen;
    g = offer_at(-1, thread, {op(areg, -1, -1)});
    wait_shown(g);
    seen = shown_of(g);
    if (seen == null) begin
      fail($sformatf("%s: reader not shown", what));
      return;
    end
    expect_that(seen.src_valid[0][0] && seen.src_tag[0][0] == tag, $sformatf(
                "%s: t%0d r%0d shown with tag %0d, expected %0d",
                what, thread, areg, seen.src_tag[0][0], tag));
    expect_that(seen.src_ready[0][0] == ready, $sformatf(
                "%s: ready %0d, expected %0d", what, seen.src_ready[0][0], ready));
  endtask

  virtual task body();
    pyr_ren_group g;
    pyr_ren_group held;
    pyr_ren_shown seen;
    int write_cycle;
    int other = cfg.threads - 1;
    require_expected({"ren_unwritten"});
    keep_shown();

    // Read the reset tag before any write
    phase("read registers never written");
    read(0, FIRST, cfg.reset_tag(0, FIRST), 0, "first read", g);
    if (other != 0) read(other, FIRST, cfg.reset_tag(other, FIRST), 0, "other thread", g);
    read(0, FIRST, cfg.reset_tag(0, FIRST), 0, "second read", g);

    // Write the reset tag to set its ready bit
    phase("write the reset tag");
    write_cycle = now() + 1;
    write_at(write_cycle, cfg.reset_tag(0, FIRST));
    wait_until(write_cycle);
    read(0, FIRST, cfg.reset_tag(0, FIRST), 1, "read after the write", g);
    if (other != 0) read(other, FIRST, cfg.reset_tag(other, FIRST), 0, "other thread after it", g);

    // Hold a reader in the output queue while its tag is written
    phase("write while the reader waits in the output queue");
    down_force(0, 0);
    held = offer_at(-1, 0, {op(HELD, -1, -1)});
    while (!held.done) @(env.cycle_end);
    write_cycle = now() + 3;
    write_at(write_cycle, cfg.reset_tag(0, HELD));
    wait_until(write_cycle);
    down_force(0, -1);
    wait_shown(held);
    seen = shown_of(held);
    expect_that(held.show_cycle == write_cycle + 1, $sformatf(
                "held reader shown in cycle %0d, write in %0d", held.show_cycle, write_cycle));
    if (seen != null)
      expect_that(seen.src_tag[0][0] == cfg.reset_tag(0, HELD) && seen.src_ready[0][0],
                  "held reader shows the reset tag ready");

    // Boot thread 0 and read again
    phase("boot thread 0 and read again");
    boot(0);
    read(0, FIRST, env.model.map[0][FIRST].dest_tag, 1, "read after boot", g);
    auto_execute(1);
    auto_commit(1);
    wait_idle();
  endtask
endclass
