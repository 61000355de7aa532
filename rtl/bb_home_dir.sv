// Bushbaby home snoop filter

module bb_home_dir
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Clear walk and detached caches
    output logic                     dir_init_done_o,
    input  logic        [CACHES-1:0] evict_dir_detached_i,
    input  logic        [CACHES-1:0] evict_dir_lost_i,
    output lost_count_t              dir_regs_lost_count_o,

    // Lookups
    input  logic            tbl_dir_lookup_valid_i,
    // Only alloc decides the lookup; the kind is for the engine.
    // verilator lint_off UNUSEDSIGNAL
    input  dir_lookup_t     tbl_dir_lookup_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic            dir_tbl_lookup_ready_o,
    output logic            dir_eng_lookup_valid_o,
    output dir_lookup_rsp_t dir_eng_lookup_o,

    // Engine deltas
    input  logic       eng_dir_delta_valid_i,
    input  eng_delta_t eng_dir_delta_i,
    output logic       dir_eng_delta_ready_o,
    output logic       dir_eng_delta_done_valid_o,
    output slot_id_t   dir_eng_delta_done_slot_o,

    // Lines held by slots that will add a holder
    input slot_mask_t             eng_dir_hold_valid_i,
    input line_addr_t [SLOTS-1:0] eng_dir_hold_line_i,

    // Eviction ops
    input  logic           evict_dir_op_valid_i,
    input  evict_dir_op_t  evict_dir_op_i,
    output logic           dir_evict_op_ready_o,
    output logic           dir_evict_rsp_valid_o,
    output evict_dir_rsp_t dir_evict_rsp_o
);

  localparam int unsigned ENTRY_W = $bits(dir_entry_t);
  localparam int unsigned QUEUES = 3;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam dir_set_t LAST_SET = dir_set_t'(DIR_SETS - 1);

  // Queue order is also the priority order
  localparam int unsigned Q_DELTA = 0;
  localparam int unsigned Q_EVICT = 1;
  localparam int unsigned Q_LOOKUP = 2;

  typedef enum logic [1:0] {
    OP_LOOKUP = 2'd0,
    OP_DELTA  = 2'd1,
    OP_EVICT  = 2'd2,
    OP_SCRUB  = 2'd3
  } op_kind_e;

  // One pipeline op; each kind uses some of the fields
  typedef struct packed {
    op_kind_e    kind;
    line_addr_t  line;
    slot_id_t    slot;
    logic        alloc;
    cache_id_t   cache;
    evq_id_t     entry;
    cache_mask_t remove;
    cache_mask_t add;
    owner_op_e   owner_op;
    cache_id_t   owner;
    logic        lost;
  } dir_op_t;

  typedef logic [QUEUE_COUNT_W-1:0] queue_count_t;
  typedef logic [DIR_WAYS-1:0] way_mask_t;
  typedef dir_entry_t [DIR_WAYS-1:0] set_entries_t;

  // A scrub writes several ways of its set at once
  typedef struct packed {
    way_mask_t    valid;
    dir_set_t     set;
    set_entries_t entries;
  } dir_write_t;

  // A way holds a line when a cache is recorded or a lookup reserved it
  function automatic logic entry_hit(dir_tag_t entry_tag, cache_mask_t presence, logic owned,
                                     dir_tag_t tag);
    return entry_tag == tag && (presence != '0 || owned);
  endfunction

  function automatic dir_way_t lowest_way(way_mask_t mask);
    dir_way_t way;
    way = '0;
    for (int w = DIR_WAYS - 1; w >= 0; w--) begin
      if (mask[w]) begin
        way = dir_way_t'(w);
      end
    end
    return way;
  endfunction

  // Pick the first way at or after the pointer that is not reserved, else the pointer's way
  function automatic dir_way_t first_unreserved(way_mask_t reserved, dir_way_t start);
    dir_way_t candidate;
    first_unreserved = start;
    for (int offset = DIR_WAYS - 1; offset >= 0; offset--) begin
      candidate = start + dir_way_t'(offset);
      if (!reserved[candidate]) begin
        first_unreserved = candidate;
      end
    end
  endfunction

  // Apply new holders and owner to a way
  // An owner loses its flag when its own presence bit is removed. An entry whose owner was
  // already gone is marked lost, and keeps the flag until it empties or gets a new owner.
  function automatic dir_entry_t entry_update(dir_entry_t entry, cache_mask_t remove,
                                              cache_mask_t add, owner_op_e owner_op,
                                              cache_id_t owner);
    dir_entry_t updated;
    updated = entry;
    updated.presence = (entry.presence & ~remove) | add;
    if (owner_op == OWNER_SET) begin
      updated.owned = 1'b1;
      updated.owner = owner;
    end else if (owner_op == OWNER_CLEAR) begin
      updated.owned = 1'b0;
    end
    if (owner_op == OWNER_KEEP && entry.presence[entry.owner] && !updated.presence[entry.owner])
    begin
      updated.owned = 1'b0;
    end
    if (!updated.owned) begin
      updated.owner = '0;
    end
    if (updated.presence == '0) begin
      updated = '0;
    end
    return updated;
  endfunction

  // Clear walk
  logic                                            init_done_q;
  dir_set_t                                        clear_set_q;

  // Input queues
  dir_op_t         [  QUEUES-1:0]                  source_op;
  logic            [  QUEUES-1:0]                  source_valid;
  dir_op_t         [  QUEUES-1:0][QUEUE_DEPTH-1:0] queue_q;
  queue_count_t    [  QUEUES-1:0]                  queue_count_q;
  queue_count_t    [  QUEUES-1:0]                  queue_count_d;
  logic            [  QUEUES-1:0]                  queue_push;
  logic            [  QUEUES-1:0]                  queue_pop;
  logic            [  QUEUES-1:0]                  queue_ready_q;
  logic            [  QUEUES-1:0]                  queue_avail;
  logic            [  QUEUES-1:0]                  queue_pick;

  // D0 and the macros
  logic                                            d0_valid;
  dir_op_t                                         d0_op;
  dir_set_t                                        d0_set;
  logic            [DIR_WAYS-1:0]                  macro_wr_req;
  dir_set_t                                        macro_wr_set;
  set_entries_t                                    macro_wr_entry;
  set_entries_t                                    macro_rd_entries;

  // D1
  logic                                            d1_valid_q;
  dir_op_t                                         d1_op_q;
  way_mask_t                                       d1_hit;
  way_mask_t                                       d1_reserved;
  dir_set_t                                        d1_set;
  dir_tag_t                                        d1_tag;

  // D2
  logic                                            d2_valid_q;
  dir_op_t                                         d2_op_q;
  logic                                            d1_held;
  logic                                            d2_held_q;
  dir_set_t                                        d2_set;
  dir_tag_t                                        d2_tag;
  set_entries_t                                    d2_raw_q;
  way_mask_t                                       d2_hit_q;
  way_mask_t                                       d2_reserved_q;
  logic                                            d2_forward_1;
  logic                                            d2_forward_2;
  set_entries_t                                    d2_entries;
  way_mask_t                                       d2_hit;
  way_mask_t                                       d2_free;
  way_mask_t                                       d2_reserved;
  dir_way_t                                        d2_hit_way;
  dir_way_t                                        d2_free_way;
  dir_way_t                                        d2_victim_way;
  logic                                            d2_victim_step;

  // Victim pointers
  dir_way_t        [DIR_SETS-1:0]                  pointer_q;
  dir_way_t                                        d2_pointer_q;
  logic                                            d2_pointer_bypass_q;
  dir_way_t                                        d2_pointer;
  logic                                            step_q;
  dir_set_t                                        step_set_q;
  dir_way_t                                        step_way_q;
  dir_entry_t                                      d2_found;
  logic                                            d2_found_hit;
  dir_write_t                                      d2_write;
  dir_write_t                                      write_1_q;
  dir_write_t                                      write_2_q;
  dir_lookup_rsp_t                                 lookup_rsp;
  logic                                            recorded;

  // Scrub and lost lines
  slot_mask_t                                      hold_in_set;
  way_mask_t                                       scrub_held;
  way_mask_t                                       scrub_mask;
  way_mask_t                                       scrub_lost;
  set_entries_t                                    scrub_entries;
  lost_count_t                                     lost_count;

  // Responses
  logic                                            lookup_rsp_valid_q;
  dir_lookup_rsp_t                                 lookup_rsp_q;
  logic                                            delta_done_valid_q;
  slot_id_t                                        delta_done_slot_q;
  logic                                            evict_rsp_valid_q;
  evict_dir_rsp_t                                  evict_rsp_q;
  lost_count_t                                     lost_count_q;

  // Walk every set once after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_set_q <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      clear_set_q <= clear_set_q + dir_set_t'(1);
      init_done_q <= clear_set_q == LAST_SET;
    end
  end

  assign dir_init_done_o = init_done_q;

  // Convert the three sources to pipeline ops
  always_comb begin
    source_op = '0;
    source_valid[Q_DELTA] = eng_dir_delta_valid_i;
    source_op[Q_DELTA].kind = OP_DELTA;
    source_op[Q_DELTA].line = eng_dir_delta_i.delta.line;
    source_op[Q_DELTA].slot = eng_dir_delta_i.slot;
    source_op[Q_DELTA].remove = eng_dir_delta_i.delta.remove;
    source_op[Q_DELTA].add = eng_dir_delta_i.delta.add;
    source_op[Q_DELTA].owner_op = eng_dir_delta_i.delta.owner_op;
    source_op[Q_DELTA].owner = eng_dir_delta_i.delta.owner;
    source_op[Q_DELTA].lost = eng_dir_delta_i.delta.lost;

    source_valid[Q_EVICT] = evict_dir_op_valid_i;
    source_op[Q_EVICT].kind = evict_dir_op_i.op == EVOP_SCRUB ? OP_SCRUB : OP_EVICT;
    source_op[Q_EVICT].line = evict_dir_op_i.line;
    source_op[Q_EVICT].cache = evict_dir_op_i.cache;
    source_op[Q_EVICT].entry = evict_dir_op_i.entry;

    source_valid[Q_LOOKUP] = tbl_dir_lookup_valid_i;
    source_op[Q_LOOKUP].kind = OP_LOOKUP;
    source_op[Q_LOOKUP].line = tbl_dir_lookup_i.line;
    source_op[Q_LOOKUP].slot = tbl_dir_lookup_i.slot;
    source_op[Q_LOOKUP].alloc = tbl_dir_lookup_i.alloc;
    source_op[Q_LOOKUP].cache = tbl_dir_lookup_i.port[CACHE_W-1:0];
  end

  // Pick the first source with an op; an empty queue passes its input straight to D0
  always_comb begin
    queue_pick = '0;
    d0_valid   = 1'b0;
    d0_op      = source_op[Q_LOOKUP];
    for (int q = QUEUES - 1; q >= 0; q--) begin
      queue_avail[q] = init_done_q && (queue_count_q[q] != '0 || source_valid[q]);
      if (queue_avail[q]) begin
        queue_pick = '0;
        queue_pick[q] = 1'b1;
        d0_valid = 1'b1;
        d0_op = queue_count_q[q] != '0 ? queue_q[q][0] : source_op[q];
      end
    end
  end

  // Input queues
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    assign queue_pop[q] = queue_pick[q] && queue_count_q[q] != '0;
    assign queue_push[q] = source_valid[q] && !(queue_pick[q] && queue_count_q[q] == '0);
    assign queue_count_d[q] = queue_count_q[q] + queue_count_t'(queue_push[q]) -
        queue_count_t'(queue_pop[q]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        queue_count_q[q] <= '0;
        queue_ready_q[q] <= 1'b0;
      end else begin
        queue_count_q[q] <= queue_count_d[q];
        queue_ready_q[q] <= init_done_q && QUEUE_DEPTH - int'(queue_count_d[q]) >= 2;
      end
    end

    // Shift towards the head on a pop, then append
    always_ff @(posedge clk_i) begin
      if (queue_pop[q]) begin
        queue_q[q][0] <= queue_q[q][1];
      end
      if (queue_push[q]) begin
        queue_q[q][queue_count_q[q]-queue_count_t'(queue_pop[q])] <= source_op[q];
      end
    end
  end

  assign dir_eng_delta_ready_o  = queue_ready_q[Q_DELTA];
  assign dir_evict_op_ready_o   = queue_ready_q[Q_EVICT];
  assign dir_tbl_lookup_ready_o = queue_ready_q[Q_LOOKUP];

  // Macro writes: the clear walk, then the D2 op
  always_comb begin
    if (!init_done_q) begin
      macro_wr_req   = '1;
      macro_wr_set   = clear_set_q;
      macro_wr_entry = '0;
    end else begin
      macro_wr_req   = d2_write.valid;
      macro_wr_set   = d2_write.set;
      macro_wr_entry = d2_write.entries;
    end
  end

  // One macro per way
  for (genvar w = 0; w < DIR_WAYS; w++) begin : g_way
    bb_sram_dp #(
        .DEPTH(DIR_SETS),
        .WIDTH(ENTRY_W)
    ) u_macro (
        .clk_i    (clk_i),
        .wr_req_i (macro_wr_req[w]),
        .wr_addr_i(macro_wr_set),
        .wr_data_i(macro_wr_entry[w]),
        .rd_req_i (d0_valid),
        .rd_addr_i(d0_set),
        .rd_data_o(macro_rd_entries[w])
    );

    // Compare the tags straight off the macro
    assign d1_hit[w] = entry_hit(
        macro_rd_entries[w].tag, macro_rd_entries[w].presence, macro_rd_entries[w].owned, d1_tag
    );
    assign d1_reserved[w] = macro_rd_entries[w].presence == '0 && macro_rd_entries[w].owned;
  end

  // D1 and D2 op registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= d0_valid;
      d2_valid_q <= d1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d0_valid) begin
      d1_op_q <= d0_op;
    end
    if (d1_valid_q) begin
      d2_op_q       <= d1_op_q;
      d2_raw_q      <= macro_rd_entries;
      d2_hit_q      <= d1_hit;
      d2_reserved_q <= d1_reserved;
      d2_held_q     <= d1_held;
    end
  end

  // Find a slot that holds the line of the D1 op
  always_comb begin
    d1_held = 1'b0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (eng_dir_hold_valid_i[s] && eng_dir_hold_line_i[s] == d1_op_q.line) begin
        d1_held = 1'b1;
      end
    end
  end

  assign d0_set = d0_op.line[DIR_SET_W-1:0];
  assign d1_set = d1_op_q.line[DIR_SET_W-1:0];
  assign d1_tag = d1_op_q.line[LINE_ADDR_W-1:DIR_SET_W];
  assign d2_set = d2_op_q.line[DIR_SET_W-1:0];
  assign d2_tag = d2_op_q.line[LINE_ADDR_W-1:DIR_SET_W];

  // Merge the last two writes over the entries read, the newer one last
  assign d2_forward_1 = write_1_q.set == d2_set;
  assign d2_forward_2 = write_2_q.set == d2_set;

  always_comb begin
    d2_entries  = d2_raw_q;
    d2_hit      = d2_hit_q;
    d2_reserved = d2_reserved_q;
    for (int w = 0; w < DIR_WAYS; w++) begin
      if (write_2_q.valid[w] && d2_forward_2) begin
        d2_entries[w] = write_2_q.entries[w];
        d2_hit[w] = entry_hit(
          write_2_q.entries[w].tag,
          write_2_q.entries[w].presence,
          write_2_q.entries[w].owned,
          d2_tag
        );
        d2_reserved[w] = write_2_q.entries[w].presence == '0 && write_2_q.entries[w].owned;
      end
      if (write_1_q.valid[w] && d2_forward_1) begin
        d2_entries[w] = write_1_q.entries[w];
        d2_hit[w] = entry_hit(
          write_1_q.entries[w].tag,
          write_1_q.entries[w].presence,
          write_1_q.entries[w].owned,
          d2_tag
        );
        d2_reserved[w] = write_1_q.entries[w].presence == '0 && write_1_q.entries[w].owned;
      end
      d2_free[w] = d2_entries[w].presence == '0 && !d2_entries[w].owned;
    end
  end

  assign d2_hit_way = lowest_way(d2_hit);
  assign d2_free_way = lowest_way(d2_free);
  assign d2_found_hit = d2_hit != '0;
  assign d2_found = d2_entries[d2_hit_way];

  // Choose the victim of a full set
  assign d2_victim_step = d2_valid_q && d2_op_q.kind == OP_LOOKUP && d2_op_q.alloc
      && !d2_found_hit && d2_free == '0;

  assign d2_pointer = (d2_pointer_bypass_q && step_q) ? step_way_q : d2_pointer_q;
  assign d2_victim_way = first_unreserved(d2_reserved, d2_pointer);

  // Read the pointer in D1, over the step still on its way, and note whether the op in D2
  // steps the same set
  always_ff @(posedge clk_i) begin
    if (d1_valid_q) begin
      d2_pointer_q <= (step_q && step_set_q == d1_set) ? step_way_q : pointer_q[d1_set];
      d2_pointer_bypass_q <= d1_set == d2_set;
    end
  end

  // Register each step before it is written, because the new pointer goes to every set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= 1'b0;
    end else begin
      step_q <= d2_victim_step;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d2_victim_step) begin
      step_set_q <= d2_set;
      step_way_q <= d2_victim_way + dir_way_t'(1);
    end
  end

  // Step past the victim, and zero every pointer in the clear walk
  always_ff @(posedge clk_i) begin
    if (!init_done_q) begin
      pointer_q[clear_set_q] <= '0;
    end else if (step_q) begin
      pointer_q[step_set_q] <= step_way_q;
    end
  end

  // Find the ways of a scrub that slots will still add a holder to
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      hold_in_set[s] = eng_dir_hold_valid_i[s] && eng_dir_hold_line_i[s][DIR_SET_W-1:0] == d2_set;
    end
    scrub_held = '0;
    for (int w = 0; w < DIR_WAYS; w++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (hold_in_set[s]
            && eng_dir_hold_line_i[s][LINE_ADDR_W-1:DIR_SET_W] == d2_entries[w].tag) begin
          scrub_held[w] = 1'b1;
        end
      end
    end
  end

  // Remove the scrubbed cache from every way of the set
  // A way that empties stays reserved while held. A way that the cache owned and that still
  // has holders keeps its owner, so the next lookup reports it lost.
  always_comb begin
    scrub_entries = d2_entries;
    for (int w = 0; w < DIR_WAYS; w++) begin
      scrub_mask[w] = d2_entries[w].presence[d2_op_q.cache];
      scrub_lost[w] = scrub_mask[w] && d2_entries[w].owned && d2_entries[w].owner == d2_op_q.cache;
      scrub_entries[w].presence[d2_op_q.cache] = 1'b0;
      if (scrub_entries[w].presence == '0) begin
        scrub_entries[w].owned = scrub_held[w];
        scrub_entries[w].owner = '0;
        if (!scrub_held[w]) begin
          scrub_entries[w].tag = '0;
        end
      end
    end
  end

  // Decide the write and the answer of the D2 op
  // A reserved way carries its owned flag only as the reservation mark, so a delta starts
  // from a cleared flag there.
  always_comb begin
    dir_entry_t  base;
    dir_entry_t  updated;
    cache_mask_t remaining;
    logic        single_valid;
    dir_way_t    single_way;
    base = d2_found;
    if (base.presence == '0) begin
      base.owned = 1'b0;
      base.owner = '0;
    end

    single_valid = 1'b0;
    single_way = d2_hit_way;
    updated = '0;
    remaining = '0;
    recorded = 1'b0;
    lost_count = '0;

    lookup_rsp = '0;
    lookup_rsp.slot = d2_op_q.slot;

    case (d2_op_q.kind)
      OP_LOOKUP: begin
        if (d2_found_hit) begin
          lookup_rsp.hit = 1'b1;
          lookup_rsp.way = d2_hit_way;
          lookup_rsp.lost = base.owned
              && (evict_dir_lost_i[base.owner] || !base.presence[base.owner]);
          lookup_rsp.state.presence = base.presence & ~evict_dir_detached_i;
          lookup_rsp.state.owned = base.owned && !lookup_rsp.lost
              && !evict_dir_detached_i[base.owner];
          lookup_rsp.state.owner = base.owner;
        end else if (d2_op_q.alloc && d2_free != '0) begin
          lookup_rsp.way = d2_free_way;
          single_valid = 1'b1;
          single_way = d2_free_way;
          updated.tag = d2_tag;
          updated.owned = 1'b1;
          updated.owner = d2_op_q.cache;
        end else if (d2_op_q.alloc) begin
          // Set full: the engine retries the request after the victim is back-invalidated
          lookup_rsp.full = 1'b1;
          lookup_rsp.way = d2_victim_way;
          lookup_rsp.victim = {d2_entries[d2_victim_way].tag, d2_set};
        end
      end
      OP_DELTA: begin
        single_valid = d2_found_hit;
        updated = entry_update(base, d2_op_q.remove, d2_op_q.add, d2_op_q.owner_op, d2_op_q.owner);

        // Count a lost line when the delta removes its recorded owner
        remaining = (base.presence & ~d2_op_q.remove) | d2_op_q.add;
        lost_count = lost_count_t'(d2_op_q.lost && d2_found_hit && base.owned
            && base.presence[base.owner] && !remaining[base.owner]);
      end
      OP_EVICT: begin
        recorded = d2_found_hit && base.presence[d2_op_q.cache];
        single_valid = recorded;
        updated = entry_update(base, cache_mask_t'(1) << d2_op_q.cache, '0, OWNER_KEEP, '0);

        // Keep the way reserved when a slot will still add a holder to the line, because its
        // delta would find no way once the last holder has left.
        if (updated.presence == '0 && d2_held_q) begin
          updated.tag   = d2_tag;
          updated.owned = 1'b1;
        end
      end
      OP_SCRUB: begin
        for (int w = 0; w < DIR_WAYS; w++) begin
          lost_count = lost_count + lost_count_t'(scrub_lost[w]);
        end
      end
      default: ;
    endcase

    // Write one way, or every scrubbed way
    d2_write.set = d2_set;
    if (d2_op_q.kind == OP_SCRUB) begin
      d2_write.valid   = scrub_mask;
      d2_write.entries = scrub_entries;
    end else begin
      d2_write.valid = '0;
      d2_write.valid[single_way] = single_valid;
      d2_write.entries = {DIR_WAYS{updated}};
    end
    if (!d2_valid_q) begin
      d2_write.valid = '0;
      lost_count = '0;
    end
  end

  // Keep the last two writes for the ops that read before they landed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_1_q <= '0;
      write_2_q <= '0;
    end else begin
      write_1_q <= d2_write;
      write_2_q <= write_1_q;
    end
  end

  // Responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_rsp_valid_q <= 1'b0;
      delta_done_valid_q <= 1'b0;
      evict_rsp_valid_q  <= 1'b0;
      lost_count_q       <= '0;
    end else begin
      lookup_rsp_valid_q <= d2_valid_q && d2_op_q.kind == OP_LOOKUP;
      delta_done_valid_q <= d2_valid_q && d2_op_q.kind == OP_DELTA;
      evict_rsp_valid_q  <= d2_valid_q && d2_op_q.kind inside {OP_EVICT, OP_SCRUB};
      lost_count_q       <= lost_count;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d2_valid_q && d2_op_q.kind == OP_LOOKUP) begin
      lookup_rsp_q <= lookup_rsp;
    end
    if (d2_valid_q && d2_op_q.kind == OP_DELTA) begin
      delta_done_slot_q <= d2_op_q.slot;
    end
    if (d2_valid_q && d2_op_q.kind inside {OP_EVICT, OP_SCRUB}) begin
      evict_rsp_q.entry    <= d2_op_q.entry;
      evict_rsp_q.recorded <= recorded;
    end
  end

  assign dir_eng_lookup_valid_o     = lookup_rsp_valid_q;
  assign dir_eng_lookup_o           = lookup_rsp_q;
  assign dir_eng_delta_done_valid_o = delta_done_valid_q;
  assign dir_eng_delta_done_slot_o  = delta_done_slot_q;
  assign dir_evict_rsp_valid_o      = evict_rsp_valid_q;
  assign dir_evict_rsp_o            = evict_rsp_q;
  assign dir_regs_lost_count_o      = lost_count_q;

endmodule
