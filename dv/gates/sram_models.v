// SRAM macro models for gate-level simulation

// One-port core with bit mask and BIST port
module bb_gates_sram_1p #(
    parameter WORDS  = 1024,
    parameter WIDTH  = 64,
    parameter ADDR_W = 10
) (
    input  wire              clk,
    input  wire              men,
    input  wire              wen,
    input  wire              ren,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] din,
    input  wire [ WIDTH-1:0] mask,
    input  wire              bist_clk,
    input  wire              bist_en,
    input  wire              bist_men,
    input  wire              bist_wen,
    input  wire              bist_ren,
    input  wire [ADDR_W-1:0] bist_addr,
    input  wire [ WIDTH-1:0] bist_din,
    input  wire [ WIDTH-1:0] bist_mask,
    output wire [ WIDTH-1:0] dout
);

  reg     [ WIDTH-1:0] memory                                 [0:WORDS-1];
  reg     [ WIDTH-1:0] dout_q;
  reg     [ WIDTH-1:0] merged;
  integer              row;

  // Select the BIST port when it is enabled
  wire                 port_clk = bist_en ? bist_clk : clk;
  wire                 port_men = bist_en ? bist_men : men;
  wire                 port_wen = bist_en ? bist_wen : wen;
  wire                 port_ren = bist_en ? bist_ren : ren;
  wire    [ADDR_W-1:0] port_addr = bist_en ? bist_addr : addr;
  wire    [ WIDTH-1:0] port_din = bist_en ? bist_din : din;
  wire    [ WIDTH-1:0] port_mask = bist_en ? bist_mask : mask;

  // Write through the mask, write-through when both enables are set
  always @(posedge port_clk) begin
    if (port_men === 1'b1 && port_wen === 1'b1) begin
      merged = (memory[port_addr] & ~port_mask) | (port_din & port_mask);
      if (^port_addr === 1'bx) begin
        for (row = 0; row < WORDS; row = row + 1) memory[row] <= {WIDTH{1'bx}};
      end else begin
        memory[port_addr] <= merged;
      end
      if (port_ren !== 1'b0) dout_q <= port_ren === 1'b1 ? merged : {WIDTH{1'bx}};
    end else if (port_men === 1'b1 && port_ren === 1'b1 && port_wen === 1'b0) begin
      dout_q <= memory[port_addr];
    end else if (port_men !== 1'b0 && (port_wen !== 1'b0 || port_ren !== 1'b0)) begin
      // Corrupt the word and the output on an unknown enable, so that the X is not hidden
      if (port_wen !== 1'b0) begin
        if (^port_addr === 1'bx) begin
          for (row = 0; row < WORDS; row = row + 1) memory[row] <= {WIDTH{1'bx}};
        end else begin
          memory[port_addr] <= {WIDTH{1'bx}};
        end
      end
      dout_q <= {WIDTH{1'bx}};
    end
  end

  assign dout = dout_q;

endmodule

// Two-port core, port A and port B each read or write
module bb_gates_sram_2p #(
    parameter WORDS  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = 6
) (
    input  wire              a_clk,
    input  wire              a_men,
    input  wire              a_wen,
    input  wire              a_ren,
    input  wire [ADDR_W-1:0] a_addr,
    input  wire [ WIDTH-1:0] a_din,
    output wire [ WIDTH-1:0] a_dout,
    input  wire              b_clk,
    input  wire              b_men,
    input  wire              b_wen,
    input  wire              b_ren,
    input  wire [ADDR_W-1:0] b_addr,
    input  wire [ WIDTH-1:0] b_din,
    output wire [ WIDTH-1:0] b_dout
);

  reg  [WIDTH-1:0] memory                                     [0:WORDS-1];
  reg  [WIDTH-1:0] a_dout_q;
  reg  [WIDTH-1:0] b_dout_q;
  reg              a_collision_seen;
  reg              b_collision_seen;

  wire             a_write = a_men === 1'b1 && a_wen === 1'b1;
  wire             b_write = b_men === 1'b1 && b_wen === 1'b1;
  wire             a_read = a_men === 1'b1 && a_ren === 1'b1;
  wire             b_read = b_men === 1'b1 && b_ren === 1'b1;
  wire             same_row = a_addr === b_addr;

  // The macro has no conflict handling, so a row read while the other port writes it reads
  // as unknown and is reported once per instance.
  initial begin
    a_collision_seen = 1'b0;
    b_collision_seen = 1'b0;
  end

  always @(posedge a_clk) begin
    if (a_write) begin
      memory[a_addr] <= (b_write && same_row) ? {WIDTH{1'bx}} : a_din;
      if (a_ren === 1'b1) a_dout_q <= a_din;
    end else if (a_read) begin
      a_dout_q <= (b_write && same_row) ? {WIDTH{1'bx}} : memory[a_addr];
      if (b_write && same_row && !a_collision_seen) begin
        $display("%m: port A read row %0d while port B wrote it, data undefined", a_addr);
        a_collision_seen = 1'b1;
      end
    end else if (a_men !== 1'b0 && (a_wen !== 1'b0 || a_ren !== 1'b0)) begin
      a_dout_q <= {WIDTH{1'bx}};
    end
  end

  always @(posedge b_clk) begin
    if (b_write) begin
      if (!(a_write && same_row)) memory[b_addr] <= b_din;
      if (b_ren === 1'b1) b_dout_q <= b_din;
    end else if (b_read) begin
      b_dout_q <= (a_write && same_row) ? {WIDTH{1'bx}} : memory[b_addr];
      if (a_write && same_row && !b_collision_seen) begin
        $display("%m: port B read row %0d while port A wrote it, data undefined", b_addr);
        b_collision_seen = 1'b1;
      end
    end else if (b_men !== 1'b0 && (b_wen !== 1'b0 || b_ren !== 1'b0)) begin
      b_dout_q <= {WIDTH{1'bx}};
    end
  end

  assign a_dout = a_dout_q;
  assign b_dout = b_dout_q;

endmodule

// Data bank macro
module RM_IHPSG13_1P_1024x64_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 9:0] A_ADDR,
    input  wire [63:0] A_DIN,
    input  wire        A_DLY,
    output wire [63:0] A_DOUT,
    input  wire [63:0] A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 9:0] A_BIST_ADDR,
    input  wire [63:0] A_BIST_DIN,
    input  wire [63:0] A_BIST_BM
);

  bb_gates_sram_1p #(
      .WORDS (1024),
      .WIDTH (64),
      .ADDR_W(10)
  ) u_core (
      .clk      (A_CLK),
      .men      (A_MEN),
      .wen      (A_WEN),
      .ren      (A_REN),
      .addr     (A_ADDR),
      .din      (A_DIN),
      .mask     (A_BM),
      .bist_clk (A_BIST_CLK),
      .bist_en  (A_BIST_EN),
      .bist_men (A_BIST_MEN),
      .bist_wen (A_BIST_WEN),
      .bist_ren (A_BIST_REN),
      .bist_addr(A_BIST_ADDR),
      .bist_din (A_BIST_DIN),
      .bist_mask(A_BIST_BM),
      .dout     (A_DOUT)
  );

endmodule

// Tag macro
module RM_IHPSG13_1P_256x32_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 7:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire [31:0] A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 7:0] A_BIST_ADDR,
    input  wire [31:0] A_BIST_DIN,
    input  wire [31:0] A_BIST_BM
);

  bb_gates_sram_1p #(
      .WORDS (256),
      .WIDTH (32),
      .ADDR_W(8)
  ) u_core (
      .clk      (A_CLK),
      .men      (A_MEN),
      .wen      (A_WEN),
      .ren      (A_REN),
      .addr     (A_ADDR),
      .din      (A_DIN),
      .mask     (A_BM),
      .bist_clk (A_BIST_CLK),
      .bist_en  (A_BIST_EN),
      .bist_men (A_BIST_MEN),
      .bist_wen (A_BIST_WEN),
      .bist_ren (A_BIST_REN),
      .bist_addr(A_BIST_ADDR),
      .bist_din (A_BIST_DIN),
      .bist_mask(A_BIST_BM),
      .dout     (A_DOUT)
  );

endmodule

// Two-port macro
module RM_IHPSG13_2P_64x32_c2 (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 5:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire        B_CLK,
    input  wire        B_MEN,
    input  wire        B_WEN,
    input  wire        B_REN,
    input  wire [ 5:0] B_ADDR,
    input  wire [31:0] B_DIN,
    input  wire        B_DLY,
    output wire [31:0] B_DOUT
);

  bb_gates_sram_2p #(
      .WORDS (64),
      .WIDTH (32),
      .ADDR_W(6)
  ) u_core (
      .a_clk (A_CLK),
      .a_men (A_MEN),
      .a_wen (A_WEN),
      .a_ren (A_REN),
      .a_addr(A_ADDR),
      .a_din (A_DIN),
      .a_dout(A_DOUT),
      .b_clk (B_CLK),
      .b_men (B_MEN),
      .b_wen (B_WEN),
      .b_ren (B_REN),
      .b_addr(B_ADDR),
      .b_din (B_DIN),
      .b_dout(B_DOUT)
  );

endmodule
