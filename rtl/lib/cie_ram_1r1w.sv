// Two-port RAM, one read and one write port

module cie_ram_1r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,

    input logic              wr_en_i,
    input logic [ADDR_W-1:0] wr_addr_i,
    input logic [ WIDTH-1:0] wr_data_i,

    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // The synthesis flow defines CIE_RAM_MACROS to map arrays above its 4,096-bit
  // limit to macros. SYNTHESIS alone is not used, because read_slang defines it
  // for the elaboration check too. An array of exactly 4,096 bits is mapped as
  // well when it is as deep as the shallowest register-file macro, because one
  // macro row then holds it in far less area than flops.
`ifdef CIE_RAM_MACROS
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_MIN_DEPTH = 32;
  localparam bit USE_MACRO = (WIDTH * DEPTH > FLOP_MAX_BITS) ||
      (WIDTH * DEPTH == FLOP_MAX_BITS && DEPTH >= MACRO_MIN_DEPTH);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : gen_macro
`ifdef CIE_RAM_MACROS
    cie_ram_1r1w_macro #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macro (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(rd_data_o)
    );
`endif
  end else begin : gen_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    // write port
    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    // read port, one cycle latency, old data on a same-address write
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end

endmodule
