// ============================================================================
// hsm_ram_1r1w.sv : RAM with one read and one write port
// ============================================================================

// Arrays over FLOP_MAX_BITS map to ASAP7 128 x 64 register-file macros.
// Read data appears one cycle after a read and holds until the next read.
// A read of the address written in the same cycle is not allowed.
module hsm_ram_1r1w #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_MAX_BITS;
  localparam int MACRO_DEPTH = 128;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_W = 7;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int PAD_W = COLS * MACRO_WIDTH;

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end

  end else begin : g_macros

    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [PAD_W-1:0] pad_wdata;
    logic [PAD_W-1:0] row_data[ROWS];

    if (ROWS > 1) begin : g_row
      assign read_row  = raddr[ADDR_W-1-:ROW_W];
      assign write_row = waddr[ADDR_W-1-:ROW_W];
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    if (ADDR_W >= MACRO_ADDR_W) begin : g_addr
      assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
      assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
    end else begin : g_addr_pad
      assign macro_raddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, raddr};
      assign macro_waddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, waddr};
    end

    if (PAD_W > WIDTH) begin : g_pad
      assign pad_wdata = {{(PAD_W - WIDTH) {1'b0}}, wdata};
    end else begin : g_no_pad
      assign pad_wdata = wdata;
    end

    if (ROWS > 1) begin : g_row_mux

      logic [ROW_W-1:0] last_row;

      always_ff @(posedge clk) begin
        if (re) begin
          last_row <= read_row;
        end
      end

      assign rdata = row_data[last_row][WIDTH-1:0];

    end else begin : g_no_row_mux
      assign rdata = row_data[0][WIDTH-1:0];
    end

    if (PAD_W > WIDTH) begin : g_pad_unused
      logic [ROWS-1:0] unused_pad;
      for (genvar r = 0; r < ROWS; r++) begin : g_pad_rows
        assign unused_pad[r] = ^row_data[r][PAD_W-1:WIDTH];
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_rows

      logic row_re;
      logic row_we;

      assign row_re = re && (read_row == r);
      assign row_we = we && (write_row == r);

      for (genvar c = 0; c < COLS; c++) begin : g_cols
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (row_re),
            .raddr_in (macro_raddr),
            .rdata_out(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (row_we),
            .waddr_in (macro_waddr),
            .wdata_in (pad_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end

    end

  end

endmodule
