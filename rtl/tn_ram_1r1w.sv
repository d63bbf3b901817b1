module tn_ram_1r1w #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 256,
    parameter  int unsigned MASK_W  = 1,
    parameter  int unsigned LATENCY = 1,
    localparam int unsigned ADDR_W  = $clog2(DEPTH)
) (
    input  logic              i_clk,
    // a flop build registers no enable
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [MASK_W-1:0] i_wmask,
    input  logic [ WIDTH-1:0] i_wdata
);

  localparam int unsigned SLICE_W = WIDTH / MASK_W;

  if (LATENCY != 1 && LATENCY != 2) begin : g_bad_latency
    $error("tn_ram_1r1w: LATENCY must be 1 or 2");
  end

  logic [WIDTH-1:0] rdata;

`ifdef TN_ASAP7
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam bit MACROS = WIDTH * DEPTH > FLOP_BITS_MAX;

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

  // Every pin group of the macros is driven from its own register, each
  // register driving at most eight macros, so no net of the wrapper fans out
  // across the whole array. GROUP_ROWS rows of macros share one copy.
  localparam int unsigned GROUP_MACROS = 8;
  localparam int unsigned GROUP_ROWS = (COLS >= GROUP_MACROS) ? 1 : GROUP_MACROS / COLS;
  localparam int unsigned GROUPS = (ROWS + GROUP_ROWS - 1) / GROUP_ROWS;

  // a whole-entry write needs no mask pins, the row enable carries it
  localparam bit FULL_WRITE = (PACK == 1) && (MASK_W == 1);

  // kept copy of one group: write address, data and mask, read address at LATENCY 2
  localparam int unsigned WADDR_LOW = 0;
  localparam int unsigned WDATA_LOW = WADDR_LOW + MACRO_ADDR_W;
  localparam int unsigned WMASK_LOW = WDATA_LOW + WORD_W;
  localparam int unsigned RADDR_LOW = WMASK_LOW + (FULL_WRITE ? 0 : WORD_W);
  localparam int unsigned COPY_W = RADDR_LOW + ((LATENCY == 2) ? MACRO_ADDR_W : 0);
`else
  localparam bit MACROS = 1'b0;
`endif

  // flop model
  // The array is declared outside g_flops because the formal harnesses read it as u_ram.mem.
  // A macro build leaves it undriven and unused, and synthesis removes it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDTH-1:0] mem[DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */

  if (!MACROS) begin : g_flops
    logic [WIDTH-1:0] mem_rdata;

    always_ff @(posedge i_clk) begin
      if (i_re) mem_rdata <= mem[i_raddr];
      if (i_we) begin
        for (int s = 0; s < MASK_W; s++) begin
          if (i_wmask[s]) mem[i_waddr][s*SLICE_W+:SLICE_W] <= i_wdata[s*SLICE_W+:SLICE_W];
        end
      end
    end

    if (LATENCY == 2) begin : g_late
      logic [WIDTH-1:0] late_rdata_r;

      always_ff @(posedge i_clk) late_rdata_r <= mem_rdata;

      assign rdata = late_rdata_r;
    end else begin : g_early
      assign rdata = mem_rdata;
    end
  end

`ifdef TN_ASAP7
  if (MACROS) begin : g_macros
    logic [SLOT_W-1:0] rslot;
    logic [SLOT_W-1:0] wslot;
    logic [ROW_SEL_W-1:0] rrow;
    logic [ROW_SEL_W-1:0] wrow;
    logic [WORD_W-1:0] wdata_word;
    // unused when the row enable carries the mask
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WORD_W-1:0] wmask_word;
    /* verilator lint_on UNUSEDSIGNAL */
    logic wen;

    // macro read cycle
    logic macro_re;
    logic [ROW_SEL_W-1:0] macro_rrow;
    logic [SLOT_W-1:0] macro_rslot;
    logic [ROWS-1:0] macro_ren;
    logic [GROUPS-1:0][MACRO_ADDR_W-1:0] macro_raddr;

    // delayed write, one copy per group
    logic [MACRO_ADDR_W-1:0] waddr_macro;
    logic [MACRO_ADDR_W-1:0] raddr_macro;
    logic [ROWS-1:0] wen_row_r;
    logic [COPY_W-1:0] copy_in;
    logic [GROUPS-1:0][COPY_W-1:0] copy_r;
    logic [GROUPS-1:0][MACRO_ADDR_W-1:0] waddr_copy;
    logic [GROUPS-1:0][WORD_W-1:0] wdata_copy;
    logic [GROUPS-1:0][WORD_W-1:0] wmask_copy;

    // output select
    logic [COLS-1:0][ROWS-1:0] rsel;
    logic [PACK-1:0] rslot_sel_r;
    logic [ROWS-1:0][COLS*MACRO_W-1:0] row_rdata;
    logic [COLS*MACRO_W-1:0] rdata_word;
    logic [WIDTH-1:0] rdata_entry;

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

    assign wen = FULL_WRITE ? (i_we && i_wmask[0]) : i_we;
    assign waddr_macro = MACRO_ADDR_W'(i_waddr >> PACK_LOG);
    assign raddr_macro = MACRO_ADDR_W'(i_raddr >> PACK_LOG);

    always_ff @(posedge i_clk) begin
      for (int r = 0; r < ROWS; r++) begin
        if (!i_rst_n) wen_row_r[r] <= 1'b0;
        else wen_row_r[r] <= wen && (wrow == ROW_SEL_W'(r));
      end
    end

    assign copy_in[WADDR_LOW+:MACRO_ADDR_W] = waddr_macro;
    assign copy_in[WDATA_LOW+:WORD_W] = wdata_word;

    if (!FULL_WRITE) begin : g_mask_in
      assign copy_in[WMASK_LOW+:WORD_W] = wmask_word;
    end

    if (LATENCY == 2) begin : g_raddr_in
      assign copy_in[RADDR_LOW+:MACRO_ADDR_W] = raddr_macro;
    end

    // Copies have the same inputs, so each copied bit is a register of its
    // own marked keep. Yosys merged the bits of one multi-bit register.
    for (genvar g = 0; g < GROUPS; g++) begin : g_copy
      for (genvar b = 0; b < COPY_W; b++) begin : g_bit
        localparam bit READ = b >= RADDR_LOW;

        logic bit_r;

        (* keep *)
        always_ff @(posedge i_clk) begin
          if (READ ? i_re : i_we) bit_r <= copy_in[b];
        end

        assign copy_r[g][b] = bit_r;
      end

      assign waddr_copy[g] = copy_r[g][WADDR_LOW+:MACRO_ADDR_W];
      assign wdata_copy[g] = copy_r[g][WDATA_LOW+:WORD_W];

      if (FULL_WRITE) begin : g_no_mask
        assign wmask_copy[g] = '1;
      end else begin : g_mask
        assign wmask_copy[g] = copy_r[g][WMASK_LOW+:WORD_W];
      end
    end

    // read address, straight to the macros or through a register per group
    if (LATENCY == 2) begin : g_read_late
      logic re_r;
      logic [ROW_SEL_W-1:0] rrow_r;
      logic [SLOT_W-1:0] rslot_r;
      logic [ROWS-1:0] ren_row_r;
      logic [GROUPS-1:0][MACRO_ADDR_W-1:0] raddr_copy;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          re_r <= 1'b0;
          ren_row_r <= '0;
        end else begin
          re_r <= i_re;
          for (int r = 0; r < ROWS; r++) begin
            ren_row_r[r] <= i_re && (rrow == ROW_SEL_W'(r));
          end
        end
        if (i_re) begin
          rrow_r  <= rrow;
          rslot_r <= rslot;
        end
      end

      for (genvar g = 0; g < GROUPS; g++) begin : g_raddr
        assign raddr_copy[g] = copy_r[g][RADDR_LOW+:MACRO_ADDR_W];
      end

      assign macro_re    = re_r;
      assign macro_rrow  = rrow_r;
      assign macro_rslot = rslot_r;
      assign macro_ren   = ren_row_r;
      assign macro_raddr = raddr_copy;
    end else begin : g_read_early
      assign macro_re    = i_re;
      assign macro_rrow  = rrow;
      assign macro_rslot = rslot;
      for (genvar r = 0; r < ROWS; r++) begin : g_ren
        assign macro_ren[r] = i_re && (rrow == ROW_SEL_W'(r));
      end
      for (genvar g = 0; g < GROUPS; g++) begin : g_raddr
        assign macro_raddr[g] = raddr_macro;
      end
    end

    // row and slot selects, one row select per macro column
    for (genvar c = 0; c < COLS; c++) begin : g_sel_col
      for (genvar r = 0; r < ROWS; r++) begin : g_sel_row
        logic sel_r;

        (* keep *)
        always_ff @(posedge i_clk) begin
          if (macro_re) sel_r <= (macro_rrow == ROW_SEL_W'(r));
        end

        assign rsel[c][r] = sel_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (macro_re) begin
        for (int k = 0; k < PACK; k++) begin
          rslot_sel_r[k] <= (macro_rslot == SLOT_W'(k));
        end
      end
    end

    // wmask_in is taken as active high, a set bit being written. The LEF and
    // Liberty views of the macro name the pin wmask_in, without an inversion
    // suffix, and give it no function, and the Liberty ties the write to
    // wen_in high. The platform Verilog of this macro is a single-port model
    // without the pin, so the model in syn/macros follows the pin name.
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        localparam int unsigned LOW = c * MACRO_W;
        localparam int unsigned USED = (WORD_W - LOW < MACRO_W) ? WORD_W - LOW : MACRO_W;

        logic [MACRO_W-1:0] macro_wdata;
        logic [MACRO_W-1:0] macro_wmask;

        if (USED < MACRO_W) begin : g_pad
          assign macro_wdata = {{(MACRO_W - USED) {1'b0}}, wdata_copy[r/GROUP_ROWS][LOW+:USED]};
          assign macro_wmask = FULL_WRITE ? '1 :
              {{(MACRO_W - USED) {1'b0}}, wmask_copy[r/GROUP_ROWS][LOW+:USED]};
        end else begin : g_full
          assign macro_wdata = wdata_copy[r/GROUP_ROWS][LOW+:MACRO_W];
          assign macro_wmask = FULL_WRITE ? '1 : wmask_copy[r/GROUP_ROWS][LOW+:MACRO_W];
        end

        fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .ren_in   (macro_ren[r]),
            .raddr_in (macro_raddr[r/GROUP_ROWS]),
            .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W]),
            .wclk     (i_clk),
            .wen_in   (wen_row_r[r]),
            .waddr_in (waddr_copy[r/GROUP_ROWS]),
            .wmask_in (macro_wmask),
            .wdata_in (macro_wdata)
        );
      end
    end

    // one-hot selects, so each select register drives one column of gates
    always_comb begin
      rdata_word = '0;
      for (int r = 0; r < ROWS; r++) begin
        for (int c = 0; c < COLS; c++) begin
          rdata_word[c*MACRO_W+:MACRO_W] |= row_rdata[r][c*MACRO_W+:MACRO_W]
              & {MACRO_W{rsel[c][r]}};
        end
      end
      rdata_entry = '0;
      for (int k = 0; k < PACK; k++) begin
        rdata_entry |= rdata_word[k*WIDTH+:WIDTH] & {WIDTH{rslot_sel_r[k]}};
      end
    end

    // Forwarding of the delayed write. With LATENCY 1 the write reaches the
    // macro a cycle after the read that follows it, and the macro does not
    // define the written bits of a word read in the cycle of its write.
    if (LATENCY == 1) begin : g_forward
      logic fwd_valid_r;
      logic [ADDR_W-1:0] fwd_addr_r;
      logic [MASK_W-1:0] fwd_mask_r;
      logic [WIDTH-1:0] fwd_data_r;
      logic hit_r;
      logic [MASK_W-1:0] hit_mask_r;
      logic [WIDTH-1:0] hit_data_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) fwd_valid_r <= 1'b0;
        else fwd_valid_r <= i_we;
        if (i_we) begin
          fwd_addr_r <= i_waddr;
          fwd_mask_r <= i_wmask;
          fwd_data_r <= i_wdata;
        end
        if (i_re) begin
          hit_r      <= fwd_valid_r && (i_raddr == fwd_addr_r);
          hit_mask_r <= fwd_mask_r;
          hit_data_r <= fwd_data_r;
        end
      end

      always_comb begin
        rdata = rdata_entry;
        for (int s = 0; s < MASK_W; s++) begin
          if (hit_r && hit_mask_r[s]) rdata[s*SLICE_W+:SLICE_W] = hit_data_r[s*SLICE_W+:SLICE_W];
        end
      end
    end else begin : g_no_forward
      assign rdata = rdata_entry;
    end

`ifndef SYNTHESIS
    a_one_row_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wen_row_r));
    a_one_row_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(macro_ren));
`endif
  end
`endif

`ifndef SYNTHESIS
  // same-entry read and write
  // The macros do not define the word read from an entry written in the same
  // cycle, so simulation returns a poison word for every build of the wrapper.
  localparam logic [WIDTH-1:0] POISON = WIDTH'({(WIDTH + 15) / 16{16'hdead}});

  logic collide_r;
  logic collide;

  always_ff @(posedge i_clk) begin
    if (i_re) collide_r <= i_we && i_wmask != '0 && i_raddr == i_waddr;
  end

  if (LATENCY == 2) begin : g_collide_late
    logic collide_late_r;

    always_ff @(posedge i_clk) collide_late_r <= collide_r;

    assign collide = collide_late_r;
  end else begin : g_collide_early
    assign collide = collide_r;
  end

  assign o_rdata = collide ? POISON : rdata;
`else
  assign o_rdata = rdata;
`endif

endmodule
