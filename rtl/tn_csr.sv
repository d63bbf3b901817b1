module tn_csr
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CELLS   = 32768,
    parameter  int unsigned NUM_CLASSES = 8,
    parameter  int unsigned NUM_GROUPS  = 4096,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input  logic                                                          i_clk,
    input  logic                                                          i_rst_n,
    input  logic                                                          i_psel,
    input  logic                                                          i_penable,
    input  logic                                                          i_pwrite,
    input  logic         [  APB_ADDR_W-1:0]                               i_paddr,
    input  logic         [  APB_DATA_W-1:0]                               i_pwdata,
    input  logic         [APB_DATA_W/8-1:0]                               i_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection attributes are accepted and ignored
    input  logic         [             2:0]                               i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [  APB_DATA_W-1:0]                               o_prdata,
    output logic                                                          o_pready,
    output logic                                                          o_pslverr,
    output logic                                                          o_irq,
    input  logic                                                          i_init_done,
    output tn_pg_cfg_t   [ NUM_CLASSES-1:0]                               o_pg_cfg,
    output tn_q_cfg_t    [ NUM_CLASSES-1:0]                               o_q_cfg,
    output tn_glb_cfg_t                                                   o_glb_cfg,
    output tn_sch_cfg_t  [  NUM_QUEUES-1:0]                               o_sch_cfg,
    output logic         [   NUM_PORTS-1:0]                               o_flush,
    input  logic         [   NUM_PORTS-1:0]                               i_port_empty,
    input  logic         [   NUM_PORTS-1:0]                               i_port_idle,
    input  logic         [   NUM_PORTS-1:0]                               i_port_busy,
    input  tn_drop_evt_t [             1:0]                               i_drop_evt,
    input  tn_drop_evt_t [             1:0]                               i_disc_evt,
    input  tn_mark_evt_t [             1:0]                               i_mark_evt,
    input  logic         [   NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] i_ing_cells,
    input  logic         [   NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] i_ing_desc,
    input  logic         [  NUM_QUEUES-1:0][    COUNT_W-1:0]              i_q_cells,
    input  logic         [  NUM_QUEUES-1:0][    COUNT_W-1:0]              i_q_desc,
    input  logic         [     COUNT_W-1:0]                               i_shared_used,
    input  logic         [     COUNT_W-1:0]                               i_headroom_used,
    input  logic         [     COUNT_W-1:0]                               i_desc_used,
    input  logic         [     COUNT_W-1:0]                               i_free_count
);

  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned REG_W = 4;
  localparam int unsigned NUM_IRQS = 3;
  localparam int unsigned QUIET_CYCLES = 4;
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);
  localparam logic [APB_DATA_W-1:0] BLOCK_ID = 32'h544E_0100;
  localparam int unsigned CELLS_LOG2 = $clog2(NUM_CELLS);
  localparam int unsigned GROUPS_LOG2 = $clog2(NUM_GROUPS);
  localparam logic [APB_DATA_W-1:0] BUILD_PARAMS = {
    8'(GROUPS_LOG2), 8'(CELLS_LOG2), 8'(NUM_CLASSES), 8'(NUM_PORTS)
  };

  typedef enum logic [REG_W-1:0] {
    REG_ID            = 4'd0,
    REG_PARAMS        = 4'd1,
    REG_STATUS        = 4'd2,
    REG_CTRL          = 4'd3,
    REG_IRQ_STATUS    = 4'd4,
    REG_IRQ_MASK      = 4'd5,
    REG_FLUSH         = 4'd6,
    REG_FLUSH_DONE    = 4'd7,
    REG_SHARED_SIZE   = 4'd8,
    REG_DESC_RESERVE  = 4'd9,
    REG_FREE_COUNT    = 4'd12,
    REG_SHARED_USED   = 4'd13,
    REG_HEADROOM_USED = 4'd14,
    REG_DESC_USED     = 4'd15
  } reg_e;

  typedef enum logic [1:0] {
    IRQ_INIT_DONE     = 2'd0,
    IRQ_FLUSH_DONE    = 2'd1,
    IRQ_HEADROOM_DROP = 2'd2
  } irq_e;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_READ,
    ST_RESP
  } state_e;

  // transfer state
  state_e state_r;
  state_e state_nxt;
  logic access;
  logic [APB_ADDR_W-1:0] addr_r;
  logic write_r;
  logic [APB_DATA_W-1:0] wdata_r;
  logic [APB_DATA_W-1:0] mask_r;
  logic [APB_DATA_W-1:0] mask_nxt;
  logic error_r;
  logic error_nxt;
  logic pready_r;
  logic [APB_DATA_W-1:0] prdata_r;
  logic [APB_DATA_W-1:0] prdata_nxt;
  logic wr_valid;

  assign access = i_psel && i_penable;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE: if (access) state_nxt = i_pwrite ? ST_RESP : ST_READ;
      ST_READ: state_nxt = ST_RESP;
      ST_RESP: state_nxt = ST_IDLE;
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_comb begin
    for (int b = 0; b < STRB_W; b++) mask_nxt[8*b+:8] = {8{i_pstrb[b]}};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= ST_IDLE;
      error_r  <= 1'b0;
      pready_r <= 1'b0;
      prdata_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (state_r == ST_IDLE) error_r <= error_nxt;
      pready_r <= state_nxt == ST_RESP;
      prdata_r <= prdata_nxt;
    end
  end

  // The request is captured in every idle cycle, reset included, so the
  // setup phase has loaded it by the first access cycle. This holds for a
  // setup phase in the last cycle of reset too.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == ST_IDLE) begin
      addr_r  <= i_paddr;
      write_r <= i_pwrite;
      wdata_r <= i_pwdata;
      mask_r  <= mask_nxt;
    end
  end

  assign wr_valid  = state_r == ST_RESP && write_r && !error_r;
  assign o_pready  = pready_r;
  assign o_pslverr = pready_r && error_r;
  assign o_prdata  = prdata_r;

  // address decode
  logic glb_page;
  reg_e reg_sel;
  logic glb_hit;
  logic glb_read_only;
  logic cfg_hit;
  logic cnt_hit;
  logic cnt_read_only;

  assign glb_page = addr_r[APB_ADDR_W-1:6] == '0;
  assign reg_sel  = reg_e'(addr_r[5:2]);

  always_comb begin
    glb_hit = 1'b0;
    glb_read_only = 1'b0;
    if (glb_page) begin
      unique case (reg_sel)
        REG_ID, REG_PARAMS, REG_STATUS, REG_FLUSH_DONE, REG_FREE_COUNT, REG_SHARED_USED,
            REG_HEADROOM_USED, REG_DESC_USED: begin
          glb_hit = 1'b1;
          glb_read_only = 1'b1;
        end
        REG_CTRL, REG_IRQ_STATUS, REG_IRQ_MASK, REG_FLUSH: glb_hit = 1'b1;
        default: ;
      endcase
    end
  end

  // checked in the first access cycle, when addr_r holds the setup address
  logic mapped;
  logic read_only;

  assign mapped = glb_hit || cfg_hit || cnt_hit;
  assign read_only = glb_read_only || cnt_read_only;
  assign error_nxt = !mapped || (i_pwrite && read_only);

  // global writes
  logic commit;
  logic [NUM_PORTS-1:0] flush_r;
  logic [NUM_PORTS-1:0] flush_nxt;
  logic [NUM_IRQS-1:0] irq_mask_r;
  logic [NUM_IRQS-1:0] irq_mask_nxt;
  logic [NUM_IRQS-1:0] irq_clear;

  assign commit = wr_valid && glb_page && reg_sel == REG_CTRL && wdata_r[0] && mask_r[0];
  assign irq_clear = (wr_valid && glb_page && reg_sel == REG_IRQ_STATUS)
      ? NUM_IRQS'(wdata_r & mask_r) : '0;

  always_comb begin
    flush_nxt = flush_r;
    irq_mask_nxt = irq_mask_r;
    if (wr_valid && glb_page && reg_sel == REG_FLUSH) begin
      flush_nxt = NUM_PORTS'((32'(flush_r) & ~mask_r) | (wdata_r & mask_r));
    end
    if (wr_valid && glb_page && reg_sel == REG_IRQ_MASK) begin
      irq_mask_nxt = NUM_IRQS'((32'(irq_mask_r) & ~mask_r) | (wdata_r & mask_r));
    end
  end

  // flush done after four quiet cycles
  logic [NUM_PORTS-1:0] port_quiet;
  logic [NUM_PORTS-1:0][QUIET_W-1:0] quiet_r;
  logic [NUM_PORTS-1:0][QUIET_W-1:0] quiet_nxt;
  logic [NUM_PORTS-1:0] flush_done;
  logic [NUM_PORTS-1:0] flush_done_r;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_quiet[p] = flush_r[p] && i_port_empty[p] && i_port_idle[p] && !i_port_busy[p];
      if (!port_quiet[p]) quiet_nxt[p] = '0;
      else if (quiet_r[p] == QUIET_W'(QUIET_CYCLES)) quiet_nxt[p] = quiet_r[p];
      else quiet_nxt[p] = quiet_r[p] + QUIET_W'(1);
      flush_done[p] = flush_r[p] && quiet_r[p] == QUIET_W'(QUIET_CYCLES);
    end
  end

  // interrupts
  logic init_done_r;
  logic [NUM_IRQS-1:0] irq_set;
  logic [NUM_IRQS-1:0] irq_status_r;
  logic [NUM_IRQS-1:0] irq_status_nxt;
  logic irq_r;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_INIT_DONE] = i_init_done && !init_done_r;
    irq_set[IRQ_FLUSH_DONE] = |(flush_done & ~flush_done_r);
    for (int l = 0; l < 2; l++) begin
      if (i_drop_evt[l].valid && i_drop_evt[l].reason == DROP_HEADROOM) begin
        irq_set[IRQ_HEADROOM_DROP] = 1'b1;
      end
    end
    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r      <= '0;
      quiet_r      <= '0;
      flush_done_r <= '0;
      init_done_r  <= 1'b0;
      irq_status_r <= '0;
      irq_mask_r   <= '0;
      irq_r        <= 1'b0;
    end else begin
      flush_r      <= flush_nxt;
      quiet_r      <= quiet_nxt;
      flush_done_r <= flush_done;
      init_done_r  <= i_init_done;
      irq_status_r <= irq_status_nxt;
      irq_mask_r   <= irq_mask_nxt;
      irq_r        <= |(irq_status_r & irq_mask_r);
    end
  end

  assign o_flush = flush_r;
  assign o_irq   = irq_r;

  // read, first mux stage
  logic [APB_DATA_W-1:0] glb_rd_r;
  logic [APB_DATA_W-1:0] glb_rd_nxt;
  logic [APB_DATA_W-1:0] cfg_rd;
  logic [APB_DATA_W-1:0] cnt_rd;

  always_comb begin
    glb_rd_nxt = '0;
    if (glb_page) begin
      unique case (reg_sel)
        REG_ID: glb_rd_nxt = BLOCK_ID;
        REG_PARAMS: glb_rd_nxt = BUILD_PARAMS;
        REG_STATUS: glb_rd_nxt = 32'(i_init_done);
        REG_IRQ_STATUS: glb_rd_nxt = 32'(irq_status_r);
        REG_IRQ_MASK: glb_rd_nxt = 32'(irq_mask_r);
        REG_FLUSH: glb_rd_nxt = 32'(flush_r);
        REG_FLUSH_DONE: glb_rd_nxt = 32'(flush_done);
        REG_FREE_COUNT: glb_rd_nxt = 32'(i_free_count);
        REG_SHARED_USED: glb_rd_nxt = 32'(i_shared_used);
        REG_HEADROOM_USED: glb_rd_nxt = 32'(i_headroom_used);
        REG_DESC_USED: glb_rd_nxt = 32'(i_desc_used);
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    glb_rd_r <= glb_rd_nxt;
  end

  // second mux stage
  always_comb begin
    prdata_nxt = '0;
    if (state_r == ST_READ && !error_r) prdata_nxt = glb_rd_r | cfg_rd | cnt_rd;
    else if (state_r == ST_RESP) prdata_nxt = prdata_r;
  end

  tn_csr_cfg #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CELLS  (NUM_CELLS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_cfg (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_addr    (addr_r),
      .o_hit     (cfg_hit),
      .i_wr_valid(wr_valid),
      .i_wr_data (wdata_r),
      .i_wr_mask (mask_r),
      .i_commit  (commit),
      .o_rd_data (cfg_rd),
      .o_pg_cfg  (o_pg_cfg),
      .o_q_cfg   (o_q_cfg),
      .o_glb_cfg (o_glb_cfg),
      .o_sch_cfg (o_sch_cfg)
  );

  tn_csr_cnt #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_cnt (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_addr     (addr_r),
      .o_hit      (cnt_hit),
      .o_read_only(cnt_read_only),
      .i_wr_valid (wr_valid),
      .i_wr_mask  (mask_r),
      .o_rd_data  (cnt_rd),
      .i_drop_evt (i_drop_evt),
      .i_disc_evt (i_disc_evt),
      .i_mark_evt (i_mark_evt),
      .i_ing_cells(i_ing_cells),
      .i_ing_desc (i_ing_desc),
      .i_q_cells  (i_q_cells),
      .i_q_desc   (i_q_desc)
  );

  // apb protocol
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !i_penable |=> i_psel && i_penable);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && i_penable && !o_pready |=> i_psel && i_penable);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && !o_pready |=> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && i_pwrite && !o_pready |=> $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ));

  // responses
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != ST_IDLE |-> i_psel && i_penable);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_RESP |-> addr_r == i_paddr && write_r == i_pwrite);

  // flush
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (flush_done & ~flush_r) == '0);

endmodule
