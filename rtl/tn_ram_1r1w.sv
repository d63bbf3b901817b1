module tn_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned MASK_W = 1,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [MASK_W-1:0] i_wmask,
    input  logic [ WIDTH-1:0] i_wdata
);

  localparam int unsigned SLICE_W = WIDTH / MASK_W;

  logic [WIDTH-1:0] rdata;

`ifdef TN_ASAP7
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned FLOP_BITS_MAX = 4096;

  // narrow entries are packed several to a macro word, one write-mask slice each
  localparam int unsigned PACK_LOG = (WIDTH * 8 <= MACRO_W) ? 3 :
                                     (WIDTH * 4 <= MACRO_W) ? 2 :
                                     (WIDTH * 2 <= MACRO_W) ? 1 : 0;
  localparam int unsigned PACK = 1 << PACK_LOG;
  localparam int unsigned WORD_W = WIDTH * PACK;
  localparam int unsigned COLS = (WORD_W + MACRO_W - 1) / MACRO_W;
  localparam int unsigned WORDS = (DEPTH + PACK - 1) / PACK;
  localparam int unsigned ROWS = (WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned SLOT_W = (PACK > 1) ? PACK_LOG : 1;

  if (WIDTH * DEPTH <= FLOP_BITS_MAX) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_re) rdata <= mem[i_raddr];
      if (i_we) begin
        for (int s = 0; s < MASK_W; s++) begin
          if (i_wmask[s]) mem[i_waddr][s*SLICE_W+:SLICE_W] <= i_wdata[s*SLICE_W+:SLICE_W];
        end
      end
    end
  end else begin : g_macros
    logic [SLOT_W-1:0] rslot;
    logic [SLOT_W-1:0] wslot;
    logic [SLOT_W-1:0] rslot_r;
    logic [ROW_SEL_W-1:0] rrow;
    logic [ROW_SEL_W-1:0] wrow;
    logic [ROW_SEL_W-1:0] rrow_r;
    logic [MACRO_ADDR_W-1:0] raddr_macro;
    logic [MACRO_ADDR_W-1:0] waddr_macro;
    logic [COLS*MACRO_W-1:0] wdata_word;
    logic [COLS*MACRO_W-1:0] wmask_word;
    logic [ROWS-1:0][COLS*MACRO_W-1:0] row_rdata;
    logic [COLS*MACRO_W-1:0] rdata_word;

    if (PACK > 1) begin : g_slot
      assign rslot = i_raddr[PACK_LOG-1:0];
      assign wslot = i_waddr[PACK_LOG-1:0];
    end else begin : g_no_slot
      assign rslot = '0;
      assign wslot = '0;
    end

    if (ROWS > 1) begin : g_row_sel
      assign rrow = ROW_SEL_W'(i_raddr >> (PACK_LOG + MACRO_ADDR_W));
      assign wrow = ROW_SEL_W'(i_waddr >> (PACK_LOG + MACRO_ADDR_W));
    end else begin : g_one_row
      assign rrow = '0;
      assign wrow = '0;
    end

    assign raddr_macro = MACRO_ADDR_W'(i_raddr >> PACK_LOG);
    assign waddr_macro = MACRO_ADDR_W'(i_waddr >> PACK_LOG);

    // replicate the entry into every slot, the mask picks one
    always_comb begin
      wdata_word = '0;
      wmask_word = '0;
      for (int k = 0; k < PACK; k++) begin
        for (int b = 0; b < WIDTH; b++) begin
          wdata_word[k*WIDTH+b] = i_wdata[b];
          wmask_word[k*WIDTH+b] = i_wmask[b/SLICE_W] && (wslot == SLOT_W'(k));
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rslot_r <= rslot;
        rrow_r  <= rrow;
      end
    end

    // wmask_in is taken as active high, a set bit being written. The LEF and
    // Liberty views of the macro name the pin wmask_in, without an inversion
    // suffix, and give it no function, and the Liberty ties the write to
    // wen_in high. The platform Verilog of this macro is a single-port model
    // without the pin, so the model in syn/macros follows the pin name.
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .ren_in   (i_re && (rrow == ROW_SEL_W'(r))),
            .raddr_in (raddr_macro),
            .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W]),
            .wclk     (i_clk),
            .wen_in   (i_we && (wrow == ROW_SEL_W'(r))),
            .waddr_in (waddr_macro),
            .wmask_in (wmask_word[c*MACRO_W+:MACRO_W]),
            .wdata_in (wdata_word[c*MACRO_W+:MACRO_W])
        );
      end
    end

    assign rdata_word = row_rdata[rrow_r];
    assign rdata = rdata_word[rslot_r*WIDTH+:WIDTH];
  end
`else
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_re) rdata <= mem[i_raddr];
    if (i_we) begin
      for (int s = 0; s < MASK_W; s++) begin
        if (i_wmask[s]) mem[i_waddr][s*SLICE_W+:SLICE_W] <= i_wdata[s*SLICE_W+:SLICE_W];
      end
    end
  end
`endif

`ifndef SYNTHESIS
  // same-entry read and write
  // The macros do not define the word read from an entry written in the same
  // cycle, so simulation returns a poison word for every build of the wrapper.
  localparam logic [WIDTH-1:0] POISON = WIDTH'({(WIDTH + 15) / 16{16'hdead}});

  logic collide_r;

  always_ff @(posedge i_clk) begin
    if (i_re) collide_r <= i_we && i_wmask != '0 && i_raddr == i_waddr;
  end

  assign o_rdata = collide_r ? POISON : rdata;
`else
  assign o_rdata = rdata;
`endif

endmodule
