// ============================================================================
// hsm_ram_sp.sv : single-port RAM with per-slice write enables
// ============================================================================

// Arrays over FLOP_MAX_BITS map to ASAP7 macros, each slice to its own
// column of macros, so a slice write needs no mask. FLOPS_ONLY keeps an
// array of any size in flops. Read data appears one cycle after a read and
// holds until the next read.
module hsm_ram_sp #(
    parameter int DEPTH      = 256,
    parameter int SLICE_W    = 32,
    parameter int SLICES     = 1,
    parameter bit FLOPS_ONLY = 1'b0,
    parameter int ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter int WIDTH      = SLICE_W * SLICES
) (
    input  logic              clk,
    input  logic              ce,
    input  logic [SLICES-1:0] we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int FLOP_MAX_BITS = 4096;
  localparam int TOTAL_BITS = DEPTH * WIDTH;
  localparam bit USE_MACRO = !FLOPS_ONLY && (TOTAL_BITS > FLOP_MAX_BITS);

  // Macro choice: 256 x 32 for shallow arrays, 2048 x 39 otherwise
  localparam bit SHALLOW = DEPTH <= 256;
  localparam int MACRO_DEPTH = SHALLOW ? 256 : 2048;
  localparam int MACRO_WIDTH = SHALLOW ? 32 : 39;
  localparam int MACRO_ADDR_W = SHALLOW ? 8 : 11;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int COLS = (SLICE_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int PAD_W = COLS * MACRO_WIDTH;

  logic read;
  assign read = ce && (we == '0);

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    // Each word is written at a fixed index, so synthesis builds registers
    // rather than a memory and takes arrays over its memory limit
    for (genvar w = 0; w < DEPTH; w++) begin : g_words
      always_ff @(posedge clk) begin
        for (int s = 0; s < SLICES; s++) begin
          if (ce && we[s] && (addr == ADDR_W'(w))) begin
            mem[w][s*SLICE_W+:SLICE_W] <= wdata[s*SLICE_W+:SLICE_W];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (read) begin
        rdata <= mem[addr];
      end
    end

  end else begin : g_macros

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [WIDTH-1:0] row_data[ROWS];

    if (ROWS > 1) begin : g_row
      assign row = addr[ADDR_W-1-:ROW_W];
    end else begin : g_one_row
      assign row = '0;
    end

    if (ADDR_W >= MACRO_ADDR_W) begin : g_addr
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
    end else begin : g_addr_pad
      assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
    end

    // Row of the last read selects the output
    if (ROWS > 1) begin : g_row_mux

      logic [ROW_W-1:0] read_row;

      always_ff @(posedge clk) begin
        if (read) begin
          read_row <= row;
        end
      end

      assign rdata = row_data[read_row];

    end else begin : g_no_row_mux
      assign rdata = row_data[0];
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_rows

      // Address, write enables and write data reach only the selected row,
      // so each net drives one row of macros and not every macro of the
      // array. An unselected macro ignores all three.
      logic                    row_select;
      logic [MACRO_ADDR_W-1:0] row_addr;
      logic [      SLICES-1:0] row_we;
      logic [       WIDTH-1:0] row_wdata;

      assign row_select = row == ROW_W'(r);
      assign row_addr   = row_select ? macro_addr : '0;
      assign row_we     = row_select ? we : '0;
      assign row_wdata  = row_select ? wdata : '0;

      for (genvar s = 0; s < SLICES; s++) begin : g_slices

        logic             slice_ce;
        logic [PAD_W-1:0] slice_wdata;
        logic [PAD_W-1:0] slice_rdata;

        // A write leaves the slices it does not touch deselected
        assign slice_ce = ce && row_select && (read || we[s]);
        if (PAD_W > SLICE_W) begin : g_pad
          assign slice_wdata = {{(PAD_W - SLICE_W) {1'b0}}, row_wdata[s*SLICE_W+:SLICE_W]};
        end else begin : g_no_pad
          assign slice_wdata = row_wdata[s*SLICE_W+:SLICE_W];
        end
        assign row_data[r][s*SLICE_W+:SLICE_W] = slice_rdata[SLICE_W-1:0];

        if (PAD_W > SLICE_W) begin : g_pad_unused
          logic unused_pad;
          assign unused_pad = ^slice_rdata[PAD_W-1:SLICE_W];
        end

        for (genvar c = 0; c < COLS; c++) begin : g_cols
          if (SHALLOW) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk   (clk),
                .ce_in (slice_ce),
                .we_in (row_we[s]),
                .addr_in(row_addr),
                .wd_in (slice_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(slice_rdata[c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk   (clk),
                .ce_in (slice_ce),
                .we_in (row_we[s]),
                .addr_in(row_addr),
                .wd_in (slice_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(slice_rdata[c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end

      end
    end

  end

endmodule
