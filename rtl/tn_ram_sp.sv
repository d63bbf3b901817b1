module tn_ram_sp #(
    parameter  int unsigned WIDTH  = 1024,
    parameter  int unsigned DEPTH  = 4096,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] rdata;

`ifdef TN_ASAP7
  localparam int unsigned MACRO_W = 256;
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (WIDTH * DEPTH <= FLOP_BITS_MAX) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) mem[i_addr] <= i_wdata;
        else rdata <= mem[i_addr];
      end
    end
  end else begin : g_macros
    logic [COLS*MACRO_W-1:0] wdata_padded;
    logic [ROWS-1:0][COLS*MACRO_W-1:0] row_rdata;
    logic [ROW_SEL_W-1:0] row_sel;
    logic [ROW_SEL_W-1:0] row_sel_r;
    logic [MACRO_ADDR_W-1:0] macro_addr;

    assign wdata_padded = {{(COLS * MACRO_W - WIDTH) {1'b0}}, i_wdata};

    if (ROWS > 1) begin : g_row_sel
      assign row_sel = ROW_SEL_W'(i_addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    if (ADDR_W >= MACRO_ADDR_W) begin : g_addr_full
      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
    end else begin : g_addr_short
      assign macro_addr = MACRO_ADDR_W'(i_addr);
    end

    // row select follows the read by one cycle, like the macro data
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) row_sel_r <= row_sel;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en && (row_sel == ROW_SEL_W'(r))),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[c*MACRO_W+:MACRO_W]),
            .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
        );
      end
    end

    assign rdata = row_rdata[row_sel_r][WIDTH-1:0];
  end
`else
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) mem[i_addr] <= i_wdata;
      else rdata <= mem[i_addr];
    end
  end
`endif

`ifndef SYNTHESIS
  // read data after a write
  // The macro does not define its output after a write, so simulation
  // returns a poison word from a write until the next read.
  localparam logic [WIDTH-1:0] POISON = WIDTH'({(WIDTH + 15) / 16{16'hdead}});

  logic written_r;

  always_ff @(posedge i_clk) begin
    if (i_en) written_r <= i_we;
  end

  assign o_rdata = written_r ? POISON : rdata;
`else
  assign o_rdata = rdata;
`endif

endmodule
