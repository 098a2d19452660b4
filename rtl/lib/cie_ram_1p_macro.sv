// One-port RAM tiled from SRAM macros

module cie_ram_1p_macro #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,

    input  logic              en_i,
    input  logic              wr_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  localparam int unsigned SHAPES = 4;

  // macro shapes: fakeram7_128x64, fakeram_32x46, fakeram_256x128, fakeram7_64x256
  function automatic int unsigned shape_depth(input int unsigned shape);
    case (shape)
      0: return 128;
      1: return 32;
      2: return 256;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned shape_width(input int unsigned shape);
    case (shape)
      0: return 64;
      1: return 46;
      2: return 128;
      default: return 256;
    endcase
  endfunction

  // macro area in thousandths of a square micron, from the PDK's LIB files
  function automatic int unsigned shape_area(input int unsigned shape);
    case (shape)
      0: return 343985;
      1: return 61810;
      2: return 1375941;
      default: return 1517411;
    endcase
  endfunction

  function automatic int unsigned tiles(input int unsigned shape);
    return ((DEPTH + shape_depth(shape) - 1) / shape_depth(shape)) *
        ((WIDTH + shape_width(shape) - 1) / shape_width(shape));
  endfunction

  // pick the shape with the least macro area
  function automatic int unsigned best_shape();
    int unsigned best = 0;
    for (int unsigned shape = 1; shape < SHAPES; shape++) begin
      if (tiles(shape) * shape_area(shape) < tiles(best) * shape_area(best)) begin
        best = shape;
      end
    end
    return best;
  endfunction

  localparam int unsigned SHAPE = best_shape();
  localparam int unsigned MACRO_DEPTH = shape_depth(SHAPE);
  localparam int unsigned MACRO_WIDTH = shape_width(SHAPE);
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned FULL_ADDR_W = ROW_W + MACRO_ADDR_W;
  localparam int unsigned FULL_WIDTH = COLUMNS * MACRO_WIDTH;

  typedef struct packed {
    logic [ROW_W-1:0]        row;
    logic [MACRO_ADDR_W-1:0] word;
  } macro_addr_t;

  macro_addr_t addr;
  logic [FULL_WIDTH-1:0] wr_data;
  logic [FULL_WIDTH-1:0] row_rd_data[ROWS];
  logic [ROW_W-1:0] rd_row_q;

  // split the address into macro row and word
  assign addr = macro_addr_t'(FULL_ADDR_W'(addr_i));
  assign wr_data = FULL_WIDTH'(wr_data_i);

  // Keep the row of the last read, so the output holds between reads as the
  // flop model does. The macro models change their read data only on a read.
  always_ff @(posedge clk_i) begin
    if (en_i && !wr_i) begin
      rd_row_q <= addr.row;
    end
  end

  assign rd_data_o = row_rd_data[rd_row_q][WIDTH-1:0];

  // place the macro array
  for (genvar row = 0; row < ROWS; row++) begin : gen_row
    logic row_en;

    assign row_en = en_i && (addr.row == ROW_W'(row));

    for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
      if (SHAPE == 0) begin : gen_128x64
        fakeram7_128x64 u_macro (
            .clk   (clk_i),
            .ce_in (row_en),
            .we_in (wr_i),
            .addr_in(addr.word),
            .wd_in (wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(row_rd_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == 1) begin : gen_32x46
        fakeram_32x46 u_macro (
            .clk   (clk_i),
            .ce_in (row_en),
            .we_in (wr_i),
            .addr_in(addr.word),
            .wd_in (wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(row_rd_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == 2) begin : gen_256x128
        fakeram_256x128 u_macro (
            .clk   (clk_i),
            .ce_in (row_en),
            .we_in (wr_i),
            .addr_in(addr.word),
            .wd_in (wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(row_rd_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : gen_64x256
        fakeram7_64x256 u_macro (
            .clk   (clk_i),
            .ce_in (row_en),
            .we_in (wr_i),
            .addr_in(addr.word),
            .wd_in (wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(row_rd_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

endmodule
