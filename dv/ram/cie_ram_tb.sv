// RAM macro tiling testbench

module cie_ram_tb;

  // shapes of every RAM mapped to macros in both builds, and two deeper
  // than one macro
  localparam int unsigned PAIRS_1R1W = 11;
  localparam int unsigned PAIRS_1P = 3;
  localparam int unsigned PAIRS = PAIRS_1R1W + PAIRS_1P;

  localparam int unsigned WIDTHS_1R1W[PAIRS_1R1W] = '{
      576,
      512,
      128,
      256,
      512,
      144,
      128,
      256,
      512,
      64,
      64
  };
  localparam int unsigned DEPTHS_1R1W[PAIRS_1R1W] = '{
      64,
      64,
      64,
      128,
      128,
      96,
      96,
      48,
      48,
      256,
      64
  };
  localparam int unsigned WIDTHS_1P[PAIRS_1P] = '{256, 256, 64};
  localparam int unsigned DEPTHS_1P[PAIRS_1P] = '{128, 32, 300};

  logic clk;
  logic [PAIRS-1:0] done;
  int errors[PAIRS];
  int checks[PAIRS];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  for (genvar pair = 0; pair < PAIRS_1R1W; pair++) begin : gen_1r1w
    cie_ram_1r1w_pair #(
        .WIDTH(WIDTHS_1R1W[pair]),
        .DEPTH(DEPTHS_1R1W[pair])
    ) u_pair (
        .clk_i   (clk),
        .done_o  (done[pair]),
        .errors_o(errors[pair]),
        .checks_o(checks[pair])
    );
  end

  for (genvar pair = 0; pair < PAIRS_1P; pair++) begin : gen_1p
    cie_ram_1p_pair #(
        .WIDTH(WIDTHS_1P[pair]),
        .DEPTH(DEPTHS_1P[pair])
    ) u_pair (
        .clk_i   (clk),
        .done_o  (done[PAIRS_1R1W+pair]),
        .errors_o(errors[PAIRS_1R1W+pair]),
        .checks_o(checks[PAIRS_1R1W+pair])
    );
  end

  // report each shape once every pair has run
  initial begin
    int passed;
    int failed;
    passed = 0;
    failed = 0;
    @(posedge clk);
    wait (&done);
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      if (errors[pair] == 0 && checks[pair] > 1000) begin
        $display("PASS ram pair %0d, %0d cycles compared", pair, checks[pair]);
        passed++;
      end else begin
        $display("FAIL ram pair %0d: %0d mismatches in %0d cycles compared", pair, errors[pair],
                 checks[pair]);
        failed++;
      end
    end
    $display("[ram] %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
