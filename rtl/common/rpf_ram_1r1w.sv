// One-read one-write RAM on ASAP7 register file macros or flops
module rpf_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata,
    input  logic [        WIDTH-1:0] i_wmask,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = 7;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_MAX_BITS;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

  // Reads are registered and hold until the next read. A read and a write of the same address in
  // one cycle return the old data, in both forms below.
  if (USE_MACRO) begin : g_macro

    // MACRO TILES
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [    PADDED_W-1:0] padded_wdata;
    logic [    PADDED_W-1:0] padded_wmask;
    // Bits of the last column above WIDTH are never written and not read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    PADDED_W-1:0] padded_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      macro_waddr = '0;
      macro_raddr = '0;
      padded_wdata = '0;
      padded_wmask = '0;
      macro_waddr[ADDR_W-1:0] = i_waddr;
      macro_raddr[ADDR_W-1:0] = i_raddr;
      padded_wdata[WIDTH-1:0] = i_wdata;
      padded_wmask[WIDTH-1:0] = i_wmask;
    end

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeregfile_128x64 u_macro (
          .rclk(i_clk),
          .ren_in(i_re),
          .raddr_in(macro_raddr),
          .rdata_out(padded_rdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk(i_clk),
          .wen_in(i_we),
          .waddr_in(macro_waddr),
          .wdata_in(padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in(padded_wmask[column*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end

    assign o_rdata = padded_rdata[WIDTH-1:0];

  end else begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] words[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        words[i_waddr] <= (words[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= words[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

  end

  // ASSERTIONS
  if (DEPTH < 2) begin : g_bad_depth
    $error("rpf_ram_1r1w: DEPTH must be at least 2");
  end

  if (USE_MACRO && DEPTH > MACRO_DEPTH) begin : g_bad_macro_depth
    $error("rpf_ram_1r1w: arrays over 4096 bits must have DEPTH <= 128");
  end

  if (DEPTH < (1 << ADDR_W)) begin : g_range
    a_waddr_range :
    assert property (@(posedge i_clk) i_we |-> i_waddr <= ADDR_W'(DEPTH - 1));

    a_raddr_range :
    assert property (@(posedge i_clk) i_re |-> i_raddr <= ADDR_W'(DEPTH - 1));
  end

endmodule
