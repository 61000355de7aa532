  // Write order with W held low
  // Cache 0 writes back X while an I/O WriteUnique of X (even rounds) or an Upgrade of X by a
  // sharer over cache 0's O copy (odd rounds) follows a few cycles later. W is held low until
  // both writes are decided, so the home's write order alone decides what memory ends with.
  task h1_write_order();
    for (int round = 0; round < 16; round++) begin
      line_addr_t line;
      cache_op    victim;
      cache_op    upgrade;
      io_request  request;
      bit [511:0] data;
      int unsigned gap;
      line = fresh_line();
      gap = round / 2;

      // Give cache 0 the line dirty, and cache 1 a shared copy on odd rounds
      store(0, line);
      if (round % 2 != 0) load(1, line, ST_S);
      env.wait_quiet();

      // Start the writeback and the competing write with W held
      env.memory.w_hold = 1'b1;
      victim = op(0, OP_EVICT, line);
      env.wait_cycles(gap);
      if (round % 2 == 0) begin
        for (int i = 0; i < 8; i++) data[i*64+:64] = line_values::fresh();
        request = env.io.write_unique(line, data, 64'h00FF_0F0F_F0F0_FF00);
      end else begin
        upgrade = op(1, OP_STORE, line, 5);
      end
      release_w(40 + 3 * gap);
      env.wait_op(victim);
      if (round % 2 == 0) env.wait_io(request);
      else env.wait_op(upgrade);
      env.wait_quiet();

      // Check that memory, or the new owner, holds the newest line
      if (round % 2 == 0) begin
        tb_log::check(env.memory.read_line(line) == env.model.current(line), $sformatf(
                      "writeback of %h then WriteUnique %0d cycles later: memory does not hold the merged line",
                      line, gap));
      end else begin
        evict(1, line);
        env.wait_quiet();
        tb_log::check(env.memory.read_line(line) == env.model.current(line), $sformatf(
                      "writeback of %h then Upgrade %0d cycles later: memory does not hold the stored line",
                      line, gap));
      end
      load(2, line, ST_E);
    end
    env.drain_and_check();
  endtask
