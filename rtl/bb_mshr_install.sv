// Bushbaby-L1D line install sequencer

module bb_mshr_install
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entries
    input  logic [MSHRS-1:0] entry_ready_i,
    input  set_t [MSHRS-1:0] entry_set_i,
    input  way_t [MSHRS-1:0] entry_way_i,
    output logic [MSHRS-1:0] entry_start_o,
    output logic [MSHRS-1:0] entry_done_o,

    // Overlay of the beat being read
    output mshr_id_t read_id_o,
    output dword_t   read_beat_o,
    input  data_t    overlay_data_i,
    input  strb_t    overlay_strb_i,

    // Fill buffer port B
    input  logic                   answer_read_i,
    output logic                   portb_read_o,
    output logic  [FILL_ROW_W-1:0] portb_row_o,
    input  data_t                  portb_data_i,

    // Install write queue
    output logic          mshr_arr_inst_valid_o,
    output install_beat_t mshr_arr_inst_o,
    input  logic          arr_mshr_inst_done_valid_i,
    input  install_done_t arr_mshr_inst_done_i
);

  localparam int unsigned QUEUE_FREE_W = INSTALL_SLOT_W + 1;
  localparam dword_t LAST_DWORD = dword_t'(DWORDS - 1);

  typedef logic [QUEUE_FREE_W-1:0] queue_free_t;

  // Read side
  logic        read_active_q;
  mshr_id_t    read_id_q;
  dword_t      read_beat_q;
  logic        start;
  mshr_id_t    start_id;
  mshr_id_t    read_id;
  logic        read_fire;
  logic        read_last;
  queue_free_t queue_free_q;

  // Push side
  logic        write_valid_q;
  mshr_id_t    write_id_q;
  dword_t      write_beat_q;
  set_t        write_set_q;
  way_t        write_way_q;
  data_t       overlay_data_q;
  strb_t       overlay_strb_q;

  // Pick the lowest ready entry
  always_comb begin
    start_id = '0;
    for (int k = MSHRS - 1; k >= 0; k--) begin
      if (entry_ready_i[k]) begin
        start_id = mshr_id_t'(k);
      end
    end
  end

  // Read one beat per cycle while the queue has a free entry
  // Every term is a flop, and a late answer takes port B first. A line starts in the cycle of
  // the last read of the line before it, or in an idle cycle, and is read from the next cycle.
  assign read_id   = read_id_q;
  assign read_fire = read_active_q && (queue_free_q != '0) && !answer_read_i;
  assign read_last = read_beat_q == LAST_DWORD;
  assign start     = (!read_active_q || (read_fire && read_last)) && (entry_ready_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_active_q <= 1'b0;
      read_id_q     <= '0;
      read_beat_q   <= '0;
    end else begin
      if (start) begin
        read_id_q <= start_id;
      end
      if (read_fire) begin
        read_beat_q <= read_beat_q + dword_t'(1);
      end
      if (start) begin
        read_active_q <= 1'b1;
      end else if (read_fire && read_last) begin
        read_active_q <= 1'b0;
      end
    end
  end

  // Count the free entries of the install write queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_free_q <= queue_free_t'(INSTALL_SLOTS);
    end else if (read_fire != arr_mshr_inst_done_valid_i) begin
      queue_free_q <= read_fire ? queue_free_q - queue_free_t'(1) : queue_free_q + queue_free_t'(1);
    end
  end

  // Push every beat in the cycle after its read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= read_fire;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_id_q     <= '0;
      write_beat_q   <= '0;
      write_set_q    <= '0;
      write_way_q    <= '0;
      overlay_data_q <= '0;
      overlay_strb_q <= '0;
    end else if (read_fire) begin
      write_id_q     <= read_id;
      write_beat_q   <= read_beat_q;
      write_set_q    <= entry_set_i[read_id];
      write_way_q    <= entry_way_i[read_id];
      overlay_data_q <= overlay_data_i;
      overlay_strb_q <= overlay_strb_i;
    end
  end

  // Start the entries and finish each at the bank write of its last beat
  always_comb begin
    entry_start_o = '0;
    entry_done_o  = '0;
    if (start) begin
      entry_start_o[start_id] = 1'b1;
    end
    if (arr_mshr_inst_done_valid_i && arr_mshr_inst_done_i.last) begin
      entry_done_o[arr_mshr_inst_done_i.id] = 1'b1;
    end
  end

  assign read_id_o    = read_id;
  assign read_beat_o  = read_beat_q;
  assign portb_read_o = read_fire;
  assign portb_row_o  = {read_id, read_beat_q};

  // Overlay the older stores on the line data
  // Port B data arrives late in the cycle, so only a byte mux sits between it and the queue.
  always_comb begin
    mshr_arr_inst_o.id   = write_id_q;
    mshr_arr_inst_o.last = write_beat_q == LAST_DWORD;
    mshr_arr_inst_o.way  = write_way_q;
    mshr_arr_inst_o.row  = {write_set_q, write_beat_q};
    for (int unsigned b = 0; b < STRB_W; b++) begin
      mshr_arr_inst_o.data[b*8+:8] = overlay_strb_q[b] ? overlay_data_q[b*8+:8] :
                                                         portb_data_i[b*8+:8];
    end
  end

  assign mshr_arr_inst_valid_o = write_valid_q;

endmodule
