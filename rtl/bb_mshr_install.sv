// Bushbaby-L1D line install sequencer

module bb_mshr_install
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
    input  logic                   portb_free_i,
    output logic                   portb_read_o,
    output logic  [FILL_ROW_W-1:0] portb_row_o,
    input  data_t                  portb_data_i,
    output logic                   portb_hold_o,

    // Bank write
    output logic     mshr_arr_wr_valid_o,
    output bank_wr_t mshr_arr_wr_o,
    input  logic     arr_mshr_wr_ready_i
);

  // Read side
  logic     read_active_q;
  mshr_id_t read_id_q;
  dword_t   read_beat_q;
  logic     start;
  mshr_id_t start_id;
  logic     read_busy;
  mshr_id_t read_id;
  logic     read_fire;
  logic     read_last;

  // Write side
  logic     write_valid_q;
  mshr_id_t write_id_q;
  dword_t   write_beat_q;
  set_t     write_set_q;
  way_t     write_way_q;
  data_t    overlay_data_q;
  strb_t    overlay_strb_q;
  logic     write_fire;
  logic     write_free;

  assign write_fire = write_valid_q && arr_mshr_wr_ready_i;
  assign write_free = !write_valid_q || arr_mshr_wr_ready_i;

  // Pick the lowest ready entry
  always_comb begin
    start_id = '0;
    for (int k = MSHRS - 1; k >= 0; k--) begin
      if (entry_ready_i[k]) begin
        start_id = mshr_id_t'(k);
      end
    end
  end

  assign start     = !read_active_q && (entry_ready_i != '0);
  assign read_busy = read_active_q || start;
  assign read_id   = read_active_q ? read_id_q : start_id;

  // Read one beat per cycle while the previous beat leaves port B
  assign read_fire = read_busy && portb_free_i && write_free;
  assign read_last = read_beat_q == dword_t'(DWORDS - 1);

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
        read_beat_q <= read_beat_q + 1'b1;
      end
      if (read_fire && read_last) begin
        read_active_q <= 1'b0;
      end else if (start) begin
        read_active_q <= 1'b1;
      end
    end
  end

  // Hold the beat on port B until the bank takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else if (read_fire || write_fire) begin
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

  // Start and finish the entries
  always_comb begin
    entry_start_o = '0;
    entry_done_o  = '0;
    if (start) begin
      entry_start_o[start_id] = 1'b1;
    end
    if (write_fire && write_beat_q == dword_t'(DWORDS - 1)) begin
      entry_done_o[write_id_q] = 1'b1;
    end
  end

  assign read_id_o    = read_id;
  assign read_beat_o  = read_beat_q;
  assign portb_read_o = read_fire;
  assign portb_row_o  = {read_id, read_beat_q};
  assign portb_hold_o = write_valid_q && !arr_mshr_wr_ready_i;

  // Overlay the older stores on the line data
  // Port B data arrives late in the cycle, so only a byte mux sits between it and the bank.
  always_comb begin
    mshr_arr_wr_o.way  = write_way_q;
    mshr_arr_wr_o.row  = {write_set_q, write_beat_q};
    mshr_arr_wr_o.strb = '1;
    for (int unsigned b = 0; b < STRB_W; b++) begin
      mshr_arr_wr_o.data[b*8+:8] = overlay_strb_q[b] ? overlay_data_q[b*8+:8] : portb_data_i[b*8+:8];
    end
  end

  assign mshr_arr_wr_valid_o = write_valid_q;

endmodule
