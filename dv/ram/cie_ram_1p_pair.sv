// Flop model and macro tiling of one one-port RAM, side by side

module cie_ram_1p_pair #(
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

  logic              en;
  logic              wr;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] model_rd_data;
  logic [ WIDTH-1:0] macro_rd_data;
  logic              written       [DEPTH];
  logic              compare_q;
  int                cycle;

  cie_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_model (
      .clk_i    (clk_i),
      .en_i     (en),
      .wr_i     (wr),
      .addr_i   (addr),
      .wr_data_i(wr_data),
      .rd_data_o(model_rd_data)
  );

  cie_ram_1p_macro #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_macro (
      .clk_i    (clk_i),
      .en_i     (en),
      .wr_i     (wr),
      .addr_i   (addr),
      .wr_data_i(wr_data),
      .rd_data_o(macro_rd_data)
  );

  // draw random accesses, reads only of written words
  initial begin
    errors_o = 0;
    checks_o = 0;
    done_o = 1'b0;
    compare_q = 1'b0;
    en = 1'b0;
    wr = 1'b0;
    addr = '0;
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
          $display("FAIL ram_1p %0dx%0d cycle %0d: model %h macro %h", DEPTH, WIDTH, cycle,
                   model_rd_data, macro_rd_data);
        end
      end
      if (en && wr) begin
        written[addr] = 1'b1;
      end
      addr = ADDR_W'($urandom_range(DEPTH - 1));
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        wr_data[bit_index+:32] = $urandom;
      end
      en = ($urandom_range(3) != 0);
      wr = !written[addr] || ($urandom_range(1) != 0);
      if (en && !wr) begin
        compare_q = 1'b1;
      end
    end
    done_o = 1'b1;
  end

endmodule
