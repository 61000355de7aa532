// Store buffer unit testbench

module bb_store_buffer_tb;

  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;

  localparam int unsigned SEED = 32'h5b0f_1d17;
  localparam int unsigned RANDOM_CYCLES = 200_000;
  localparam int unsigned POOL_DWORDS = 12;

  typedef logic [DWORD_ADDR_W-1:0] dword_addr_t;

  typedef struct {
    dword_addr_t addr;
    data_t       data;
    strb_t       strb;
  } entry_t;

  // Design ports
  logic        clk;
  logic        rst_n;
  logic        write_valid;
  dword_addr_t write_addr;
  data_t       write_data;
  strb_t       write_strb;
  logic        write_ready;
  dword_addr_t check_addr;
  strb_t       check_strb;
  logic        check_hit;
  data_t       check_data;
  logic        check_partial;
  logic        drain_valid;
  dword_addr_t drain_addr;
  data_t       drain_data;
  strb_t       drain_strb;
  logic        drain_issue;
  logic        drain_done;
  logic        drain_cancel;
  logic        empty;
  logic        full;

  // Reference model, oldest entry first
  entry_t      model_queue        [          $];
  bit          model_inflight;
  bit          model_redrain;

  // Expected outputs of this cycle
  bit          expect_ready;
  bit          expect_hit;
  bit          expect_partial;
  data_t       expect_check_data;
  bit          expect_drain_valid;

  int unsigned passed;
  int unsigned failed;
  int unsigned seed;
  dword_addr_t pool               [POOL_DWORDS];

  // Corners reached by the random test
  int unsigned seen_issue_merge;
  int unsigned seen_full;
  int unsigned seen_cancel;
  int unsigned seen_partial;
  int unsigned seen_forward;

  bb_store_buffer u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .lsu_sb_write_valid_i  (write_valid),
      .lsu_sb_write_addr_i   (write_addr),
      .lsu_sb_write_data_i   (write_data),
      .lsu_sb_write_strb_i   (write_strb),
      .sb_lsu_write_ready_o  (write_ready),
      .lsu_sb_check_addr_i   (check_addr),
      .lsu_sb_check_strb_i   (check_strb),
      .sb_lsu_check_hit_o    (check_hit),
      .sb_lsu_check_data_o   (check_data),
      .sb_lsu_check_partial_o(check_partial),
      .sb_lsu_drain_valid_o  (drain_valid),
      .sb_lsu_drain_addr_o   (drain_addr),
      .sb_lsu_drain_data_o   (drain_data),
      .sb_lsu_drain_strb_o   (drain_strb),
      .lsu_sb_drain_issue_i  (drain_issue),
      .lsu_sb_drain_done_i   (drain_done),
      .lsu_sb_drain_cancel_i (drain_cancel),
      .sb_lsu_empty_o        (empty),
      .sb_lsu_full_o         (full)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic data_t strb_mask(strb_t strb);
    data_t mask;
    for (int b = 0; b < STRB_W; b++) begin
      mask[8*b+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

  function automatic int model_find(dword_addr_t addr);
    foreach (model_queue[i]) begin
      if (model_queue[i].addr == addr) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Predict the combinational outputs
  function automatic void model_predict();
    int    index;
    strb_t held;
    index = model_find(write_addr);
    if (index >= 0) begin
      expect_ready = !(model_inflight && index == 0);
    end else begin
      expect_ready = model_queue.size() < SB_ENTRIES;
    end

    index             = model_find(check_addr);
    expect_hit        = 1'b0;
    expect_partial    = 1'b0;
    expect_check_data = '0;
    if (index >= 0) begin
      held              = model_queue[index].strb;
      expect_check_data = model_queue[index].data;
      expect_hit        = (check_strb & ~held) == '0;
      expect_partial    = !expect_hit && ((check_strb & held) != '0);
    end

    expect_drain_valid = model_queue.size() != 0 && !model_inflight;
  endfunction

  // Apply this cycle's inputs at the edge
  function automatic void model_update();
    int    index;
    data_t mask;
    bit    write_head;
    write_head = 1'b0;
    if (write_valid && expect_ready) begin
      mask  = strb_mask(write_strb);
      index = model_find(write_addr);
      if (index >= 0) begin
        model_queue[index].data = (model_queue[index].data & ~mask) | (write_data & mask);
        model_queue[index].strb |= write_strb;
        write_head = index == 0;
      end else begin
        model_queue.push_back('{addr: write_addr, data: write_data & mask, strb: write_strb});
      end
    end
    if (drain_issue) begin
      model_inflight = 1'b1;
      model_redrain  = write_head;
    end else if (drain_done) begin
      if (!model_redrain) begin
        void'(model_queue.pop_front());
      end
      model_inflight = 1'b0;
      model_redrain  = 1'b0;
    end else if (drain_cancel) begin
      model_inflight = 1'b0;
      model_redrain  = 1'b0;
    end
  endfunction

  task automatic check(string what, logic [127:0] actual, logic [127:0] expected);
    if (actual === expected) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t %s: got %h, expected %h", $time, what, actual, expected);
    end
  endtask

  // Compare every output with the model
  task automatic compare_outputs();
    model_predict();
    check("write_ready", 128'(write_ready), 128'(expect_ready));
    check("check_hit", 128'(check_hit), 128'(expect_hit));
    check("check_partial", 128'(check_partial), 128'(expect_partial));
    if (expect_hit) begin
      check("check_data", 128'(check_data & strb_mask(check_strb)),
            128'(expect_check_data & strb_mask(check_strb)));
    end
    if (model_find(check_addr) >= 0) begin
      check("check_data_entry", 128'(check_data), 128'(expect_check_data));
    end
    check("drain_valid", 128'(drain_valid), 128'(expect_drain_valid));
    if (model_queue.size() != 0) begin
      check("drain_addr", 128'(drain_addr), 128'(model_queue[0].addr));
      check("drain_data", 128'(drain_data), 128'(model_queue[0].data));
      check("drain_strb", 128'(drain_strb), 128'(model_queue[0].strb));
    end
    check("empty", 128'(empty), 128'(model_queue.size() == 0));
    check("full", 128'(full), 128'(model_queue.size() == SB_ENTRIES));
  endtask

  task automatic idle_inputs();
    write_valid  = 1'b0;
    write_addr   = '0;
    write_data   = '0;
    write_strb   = '0;
    check_addr   = '1;
    check_strb   = '0;
    drain_issue  = 1'b0;
    drain_done   = 1'b0;
    drain_cancel = 1'b0;
  endtask

  // Compare, then advance one clock
  task automatic step();
    #1;
    compare_outputs();
    model_update();
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  task automatic write(dword_addr_t addr, data_t data, strb_t strb);
    write_valid = 1'b1;
    write_addr  = addr;
    write_data  = data;
    write_strb  = strb;
    #1;
  endtask

  task automatic probe(dword_addr_t addr, strb_t strb);
    check_addr = addr;
    check_strb = strb;
    #1;
  endtask

  task automatic expect_bit(string what, logic actual, logic expected);
    check(what, 128'(actual), 128'(expected));
  endtask

  task automatic do_reset();
    idle_inputs();
    rst_n = 1'b0;
    model_queue.delete();
    model_inflight = 1'b0;
    model_redrain  = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
  endtask

  // Drain and finish everything held
  task automatic drain_all();
    while (model_queue.size() != 0) begin
      if (!model_inflight) begin
        drain_issue = 1'b1;
      end else begin
        drain_done = 1'b1;
      end
      step();
    end
  endtask

  // Directed corners
  task automatic test_reset();
    $display("test reset");
    do_reset();
    write_addr = 37'h1;
    expect_bit("reset empty", empty, 1'b1);
    expect_bit("reset not full", full, 1'b0);
    expect_bit("reset ready", write_ready, 1'b1);
    expect_bit("reset no drain", drain_valid, 1'b0);
    step();
  endtask

  task automatic test_coalesce();
    $display("test coalescing");
    do_reset();
    write(37'h100, 64'h1111_1111_4444_3322, 8'h0F);
    step();
    write(37'h100, 64'hAAAA_BBBB_CCDD_EEFF, 8'h3C);
    step();
    write(37'h101, 64'h0123_4567_89AB_CDEF, 8'hFF);
    step();
    probe(37'h100, 8'h3F);
    expect_bit("coalesced hit", check_hit, 1'b1);
    check("coalesced data", 128'(check_data), 128'(64'h0000_BBBB_CCDD_3322));
    check("one entry per dword", 128'(drain_strb), 128'(8'h3F));
    step();
    probe(37'h100, 8'hFF);
    expect_bit("coalesced partial", check_partial, 1'b1);
    expect_bit("coalesced not hit", check_hit, 1'b0);
    step();
    probe(37'h100, 8'hC0);
    expect_bit("no overlap partial", check_partial, 1'b0);
    expect_bit("no overlap hit", check_hit, 1'b0);
    step();
    probe(37'h102, 8'h01);
    expect_bit("other dword misses", check_hit, 1'b0);
    step();

    // Coalescing into the oldest keeps the order
    write(37'h100, 64'hFFFF_0000_0000_0000, 8'hC0);
    step();
    check("oldest first", 128'(drain_addr), 128'(37'h100));
    drain_issue = 1'b1;
    step();
    drain_done = 1'b1;
    step();
    check("second drain", 128'(drain_addr), 128'(37'h101));
    drain_all();
  endtask

  task automatic test_full();
    $display("test full buffer");
    do_reset();
    for (int i = 0; i < SB_ENTRIES; i++) begin
      write(37'h200 + dword_addr_t'(i), data_t'(i) << 8, 8'h02);
      step();
    end
    expect_bit("full flag", full, 1'b1);
    write(37'h2FF, '1, 8'hFF);
    expect_bit("full rejects a new dword", write_ready, 1'b0);
    step();
    write(37'h203, 64'hFF, 8'h01);
    expect_bit("full coalesces", write_ready, 1'b1);
    step();

    // A free in the same cycle does not open a slot until the next cycle
    drain_issue = 1'b1;
    step();
    drain_done = 1'b1;
    write(37'h2FE, '1, 8'hFF);
    expect_bit("full with done", write_ready, 1'b0);
    step();
    write(37'h2FE, '1, 8'hFF);
    expect_bit("slot after done", write_ready, 1'b1);
    step();
    drain_all();
    expect_bit("drained empty", empty, 1'b1);
    step();
  endtask

  task automatic test_write_with_drain();
    $display("test write and drain to one dword");
    do_reset();
    write(37'h300, 64'h0000_0000_0000_00AA, 8'h01);
    step();
    write(37'h301, 64'h0000_0000_0000_00BB, 8'h01);
    step();

    // Write merges in the issue cycle, so the entry drains twice
    drain_issue = 1'b1;
    write(37'h300, 64'h0000_0000_0000_CC00, 8'h02);
    expect_bit("ready in issue cycle", write_ready, 1'b1);
    step();
    write(37'h300, 64'h0000_0000_00DD_0000, 8'h04);
    expect_bit("draining entry rejects", write_ready, 1'b0);
    step();
    drain_done = 1'b1;
    write(37'h300, 64'h0000_0000_00DD_0000, 8'h04);
    expect_bit("rejects with done", write_ready, 1'b0);
    step();
    expect_bit("redrain valid", drain_valid, 1'b1);
    check("redrain addr", 128'(drain_addr), 128'(37'h300));
    check("redrain data", 128'(drain_data), 128'(64'hCCAA));
    check("redrain strb", 128'(drain_strb), 128'(8'h03));
    drain_issue = 1'b1;
    write(37'h301, 64'h0000_0000_0000_EE00, 8'h02);
    step();
    drain_done = 1'b1;
    step();
    check("next after redrain", 128'(drain_addr), 128'(37'h301));
    check("next data", 128'(drain_data), 128'(64'hEEBB));
    drain_all();
  endtask

  task automatic test_cancel();
    $display("test cancel");
    do_reset();
    write(37'h400, 64'h1234, 8'h03);
    step();
    drain_issue = 1'b1;
    step();
    probe(37'h400, 8'h03);
    expect_bit("forward while draining", check_hit, 1'b1);
    drain_cancel = 1'b1;
    step();
    expect_bit("drains again", drain_valid, 1'b1);
    write(37'h400, 64'h5600_0000, 8'h08);
    expect_bit("coalesces after cancel", write_ready, 1'b1);
    step();
    check("data after cancel", 128'(drain_data), 128'(64'h5600_1234));
    drain_issue = 1'b1;
    step();
    drain_done = 1'b1;
    step();
    expect_bit("empty after cancel", empty, 1'b1);
    step();
  endtask

  task automatic test_forward();
    $display("test forwarding");
    do_reset();
    write(37'h500, 64'h8877_6655_4433_2211, 8'hFF);
    step();
    write(37'h501, 64'h0000_0000_4433_0000, 8'h0C);
    step();
    probe(37'h500, 8'hFF);
    expect_bit("full cover", check_hit, 1'b1);
    check("full cover data", 128'(check_data), 128'(64'h8877_6655_4433_2211));
    step();
    probe(37'h500, 8'h10);
    expect_bit("byte cover", check_hit, 1'b1);
    step();
    probe(37'h501, 8'h04);
    expect_bit("sub cover", check_hit, 1'b1);
    step();
    probe(37'h501, 8'h0F);
    expect_bit("partial cover", check_partial, 1'b1);
    step();
    probe(37'h501, 8'h30);
    expect_bit("disjoint", check_partial | check_hit, 1'b0);
    step();
    drain_all();
  endtask

  // Random traffic on a small pool of dwords
  task automatic test_random();
    int unsigned choice;
    $display("test random, %0d cycles", RANDOM_CYCLES);
    do_reset();
    for (int i = 0; i < POOL_DWORDS; i++) begin
      pool[i] = dword_addr_t'({$urandom(), $urandom()});
    end
    pool[1] = pool[0] ^ 37'h1;
    for (int unsigned cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      if ($urandom_range(99) < 55) begin
        write(pool[$urandom_range(POOL_DWORDS-1)], {$urandom(), $urandom()}, strb_t'($urandom_range(
              255, 1)));
      end
      choice = $urandom_range(9);
      if (choice < 7) begin
        probe(pool[$urandom_range(POOL_DWORDS-1)], strb_t'($urandom()));
      end else begin
        probe(dword_addr_t'({$urandom(), $urandom()}), strb_t'($urandom()));
      end
      if (!model_inflight) begin
        drain_issue = model_queue.size() != 0 && $urandom_range(99) < 35;
      end else begin
        choice = $urandom_range(99);
        drain_done = choice < 30;
        drain_cancel = choice >= 30 && choice < 38;
      end

      // Count corners before the edge
      #1;
      seen_issue_merge += int'(drain_issue && write_valid && write_ready && write_addr == drain_addr);
      seen_full += int'(full);
      seen_cancel += int'(drain_cancel);
      seen_partial += int'(check_partial);
      seen_forward += int'(check_hit);
      step();
      if (cycle % 50_000 == 49_999) begin
        $display("  %0d cycles, %0d passed, %0d failed", cycle + 1, passed, failed);
      end
    end
    drain_all();
    $display("  reached: %0d merges in an issue cycle, %0d full cycles, %0d cancels",
             seen_issue_merge, seen_full, seen_cancel);
    $display("  reached: %0d forwards, %0d partial overlaps", seen_forward, seen_partial);
    if (seen_issue_merge == 0 || seen_full == 0 || seen_cancel == 0 || seen_partial == 0) begin
      failed++;
      $display("FAIL random test missed a corner");
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    seed = SEED;
    seen_issue_merge = 0;
    seen_full = 0;
    seen_cancel = 0;
    seen_partial = 0;
    seen_forward = 0;
    if ($value$plusargs("seed=%d", seed)) begin
      $display("seed %0d from the command line", seed);
    end
    void'($urandom(seed));
    rst_n = 1'b0;
    idle_inputs();
    @(posedge clk);
    #1;

    test_reset();
    test_coalesce();
    test_full();
    test_write_with_drain();
    test_cancel();
    test_forward();
    test_random();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "bb_store_buffer_tb failed");
    end
    $finish;
  end

endmodule
