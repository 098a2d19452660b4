// Flop model and macro tiling of one two-port RAM, side by side

module cie_ram_1r1w_pair #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o,
    output int   checks_o
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] model_rd_data;
  logic [ WIDTH-1:0] macro_rd_data;
  logic              written       [DEPTH];
  logic              compare_q;
  int                cycle;

  cie_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_model (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(model_rd_data)
  );

  cie_ram_1r1w_macro #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_macro (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(macro_rd_data)
  );

  // draw random accesses, reads only of written words
  initial begin
    errors_o = 0;
    checks_o = 0;
    done_o = 1'b0;
    compare_q = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    for (int unsigned word = 0; word < DEPTH; word++) begin
      written[word] = 1'b0;
    end
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      if (compare_q) begin
        checks_o++;
      end
      if (compare_q && model_rd_data !== macro_rd_data) begin
        errors_o++;
        if (errors_o <= 5) begin
          $display("FAIL ram_1r1w %0dx%0d cycle %0d: model %h macro %h", DEPTH, WIDTH, cycle,
                   model_rd_data, macro_rd_data);
        end
      end
      if (wr_en) begin
        written[wr_addr] = 1'b1;
      end
      wr_en   = ($urandom_range(3) != 0);
      wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        wr_data[bit_index+:32] = $urandom;
      end
      rd_addr = ADDR_W'($urandom_range(DEPTH - 1));
      rd_en   = written[rd_addr] && ($urandom_range(2) != 0);
      if (rd_en) begin
        compare_q = 1'b1;
      end
    end
    done_o = 1'b1;
  end

endmodule
