module tn_ram_sp #(
    parameter  int unsigned WIDTH  = 1024,
    parameter  int unsigned DEPTH  = 4096,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // A request is registered in the wrapper, and the array is read or written
  // in the next cycle, the ram cycle. The write data come in the ram cycle.
  // A read wins over a write presented in the same cycle.
  logic [WIDTH-1:0] rdata;
  logic             ram_re;
  logic             ram_we;

`ifdef TN_ASAP7
  localparam int unsigned MACRO_W = 256;
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam bit MACROS = WIDTH * DEPTH > FLOP_BITS_MAX;
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // one copy of the request registers for every group of at most eight macros
  localparam int unsigned GROUP_MACROS = 8;
  localparam int unsigned GROUP_ROWS = (COLS >= GROUP_MACROS) ? 1 : GROUP_MACROS / COLS;
  localparam int unsigned GROUPS = (ROWS + GROUP_ROWS - 1) / GROUP_ROWS;
`else
  localparam bit MACROS = 1'b0;
`endif

  // flop model
  if (!MACROS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic re_r;
    logic we_r;
    logic [ADDR_W-1:0] addr_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        re_r <= 1'b0;
        we_r <= 1'b0;
      end else begin
        re_r <= i_re;
        we_r <= i_we && !i_re;
      end
    end

    always_ff @(posedge i_clk) addr_r <= i_re ? i_raddr : i_waddr;

    always_ff @(posedge i_clk) begin
      if (re_r) rdata <= mem[addr_r];
      else if (we_r) mem[addr_r] <= i_wdata;
    end

    assign ram_re = re_r;
    assign ram_we = we_r;
  end

`ifdef TN_ASAP7
  if (MACROS) begin : g_macros
    logic [COLS*MACRO_W-1:0] wdata_padded;
    logic [ROWS-1:0][COLS*MACRO_W-1:0] row_rdata;
    logic [ROW_SEL_W-1:0] rrow;
    logic [ROW_SEL_W-1:0] wrow;
    logic [MACRO_ADDR_W-1:0] raddr_macro;
    logic [MACRO_ADDR_W-1:0] waddr_macro;

    // ram cycle
    logic [ROWS-1:0] ce_row_r;
    logic [ROW_SEL_W-1:0] rrow_r;
    logic [GROUPS-1:0] read_copy;
    logic [GROUPS-1:0] write_copy;
    logic [GROUPS-1:0][MACRO_ADDR_W-1:0] macro_addr;

    // output select
    logic [ROW_SEL_W-1:0] row_sel_r;

    assign wdata_padded = {{(COLS * MACRO_W - WIDTH) {1'b0}}, i_wdata};

    if (ROWS > 1) begin : g_row_sel
      assign rrow = ROW_SEL_W'(i_raddr >> MACRO_ADDR_W);
      assign wrow = ROW_SEL_W'(i_waddr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign rrow = '0;
      assign wrow = '0;
    end

    if (ADDR_W >= MACRO_ADDR_W) begin : g_addr_full
      assign raddr_macro = i_raddr[MACRO_ADDR_W-1:0];
      assign waddr_macro = i_waddr[MACRO_ADDR_W-1:0];
    end else begin : g_addr_short
      assign raddr_macro = MACRO_ADDR_W'(i_raddr);
      assign waddr_macro = MACRO_ADDR_W'(i_waddr);
    end

    always_ff @(posedge i_clk) begin
      for (int r = 0; r < ROWS; r++) begin
        if (!i_rst_n) ce_row_r[r] <= 1'b0;
        else ce_row_r[r] <= (i_re && rrow == ROW_SEL_W'(r)) || (i_we && wrow == ROW_SEL_W'(r));
      end
      if (i_re) rrow_r <= rrow;
    end

    // Copies have the same inputs, so each copied bit is a register of its
    // own marked keep, which stops Yosys from merging them. The read and write
    // addresses are chosen after the copies, one multiplexer per group.
    for (genvar g = 0; g < GROUPS; g++) begin : g_copy
      logic read_r;
      logic write_r;

      (* keep *)
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) read_r <= 1'b0;
        else read_r <= i_re;
      end

      (* keep *)
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) write_r <= 1'b0;
        else write_r <= i_we && !i_re;
      end

      for (genvar b = 0; b < MACRO_ADDR_W; b++) begin : g_addr_bit
        logic raddr_r;
        logic waddr_r;

        (* keep *)
        always_ff @(posedge i_clk) raddr_r <= raddr_macro[b];

        (* keep *)
        always_ff @(posedge i_clk) waddr_r <= waddr_macro[b];

        assign macro_addr[g][b] = read_copy[g] ? raddr_r : waddr_r;
      end

      assign read_copy[g]  = read_r;
      assign write_copy[g] = write_r;
    end

    // row select follows the read by one cycle, like the macro data
    always_ff @(posedge i_clk) begin
      if (read_copy[0]) row_sel_r <= rrow_r;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (ce_row_r[r]),
            .we_in  (write_copy[r/GROUP_ROWS]),
            .addr_in(macro_addr[r/GROUP_ROWS]),
            .wd_in  (wdata_padded[c*MACRO_W+:MACRO_W]),
            .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
        );
      end
    end

    assign rdata  = row_rdata[row_sel_r][WIDTH-1:0];
    assign ram_re = read_copy[0];
    assign ram_we = write_copy[0];
  end
`endif

`ifndef SYNTHESIS
  // read data after a write
  // The macro does not define its output after a write, so simulation
  // returns a poison word from a write until the next read.
  localparam logic [WIDTH-1:0] POISON = WIDTH'({(WIDTH + 15) / 16{16'hdead}});

  logic written_r;

  always_ff @(posedge i_clk) begin
    if (ram_re || ram_we) written_r <= ram_we;
  end

  assign o_rdata = written_r ? POISON : rdata;
`else
  assign o_rdata = rdata;
`endif

endmodule
