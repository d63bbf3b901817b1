module tn_csr
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CELLS   = 32768,
    parameter  int unsigned NUM_CLASSES = 8,
    parameter  int unsigned NUM_GROUPS  = 4096,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input  logic                                                                 i_clk,
    input  logic                                                                 i_rst_n,
    input  logic                                                                 i_psel,
    input  logic                                                                 i_penable,
    input  logic                                                                 i_pwrite,
    input  logic             [   APB_ADDR_W-1:0]                                 i_paddr,
    input  logic             [   APB_DATA_W-1:0]                                 i_pwdata,
    input  logic             [ APB_DATA_W/8-1:0]                                 i_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection attributes are accepted and ignored
    input  logic             [              2:0]                                 i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             [   APB_DATA_W-1:0]                                 o_prdata,
    output logic                                                                 o_pready,
    output logic                                                                 o_pslverr,
    output logic                                                                 o_irq,
    input  logic                                                                 i_init_done,
    output tn_glb_cfg_t                                                          o_glb_cfg,
    output tn_pg_cfg_t       [ NUM_PROFILES-1:0]                                 o_pg_cfg,
    output logic             [    NUM_PORTS-1:0][NUM_CLASSES-1:0][PROFILE_W-1:0] o_pg_profile,
    output tn_q_cfg_t        [ NUM_PROFILES-1:0]                                 o_q_cfg,
    output logic             [   NUM_QUEUES-1:0][  PROFILE_W-1:0]                o_q_profile,
    output tn_sch_cfg_t      [   NUM_QUEUES-1:0]                                 o_sch_cfg,
    output tn_shaper_cfg_t   [    NUM_PORTS-1:0]                                 o_port_shaper,
    output logic             [WD_PRESCALE_W-1:0]                                 o_wd_prescale,
    output tn_wd_class_cfg_t [  NUM_CLASSES-1:0]                                 o_wd_cfg,
    output logic             [    NUM_PORTS-1:0]                                 o_flush,
    input  logic             [    NUM_PORTS-1:0]                                 i_port_empty,
    input  logic             [    NUM_PORTS-1:0]                                 i_port_idle,
    input  logic             [    NUM_PORTS-1:0]                                 i_port_busy,
    output tn_grp_wr_t                                                           o_grp_wr,
    output tn_grp_rd_t                                                           o_grp_rd_req,
    input  logic                                                                 i_grp_rd_ack,
    input  logic             [    MAX_PORTS-1:0]                                 i_grp_rd_data,
    input  logic             [   PEND_CNT_W-1:0]                                 i_pend_used,
    input  logic             [   NUM_QUEUES-1:0]                                 i_wd_storm_evt,
    input  logic             [   NUM_QUEUES-1:0]                                 i_wd_restore_evt,
    input  logic             [   NUM_QUEUES-1:0]                                 i_wd_state,
    input  logic             [      ERROR_W-1:0]                                 i_error,
    input  tn_drop_evt_t     [              1:0]                                 i_drop_evt,
    input  tn_drop_evt_t     [              1:0]                                 i_disc_evt,
    input  tn_copy_drop_t    [              1:0]                                 i_copy_drop,
    input  tn_mark_evt_t     [              1:0]                                 i_mark_evt,
    input  logic             [    NUM_PORTS-1:0][NUM_CLASSES-1:0][  COUNT_W-1:0] i_ing_cells,
    input  logic             [    NUM_PORTS-1:0][NUM_CLASSES-1:0][  COUNT_W-1:0] i_ing_desc,
    input  logic             [   NUM_QUEUES-1:0][    COUNT_W-1:0]                i_q_cells,
    input  logic             [   NUM_QUEUES-1:0][    COUNT_W-1:0]                i_q_desc,
    input  logic             [      COUNT_W-1:0]                                 i_shared_used,
    input  logic             [      COUNT_W-1:0]                                 i_headroom_used,
    input  logic             [      COUNT_W-1:0]                                 i_desc_used,
    input  logic             [      COUNT_W-1:0]                                 i_free_count
);

  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned REG_W = 4;
  localparam int unsigned NUM_IRQS = 8;
  localparam int unsigned QUIET_CYCLES = 4;
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);
  localparam logic [APB_DATA_W-1:0] BLOCK_ID = 32'h544E_0100;
  localparam int unsigned CELLS_LOG2 = $clog2(NUM_CELLS);
  localparam int unsigned GROUPS_LOG2 = $clog2(NUM_GROUPS);
  localparam logic [APB_DATA_W-1:0] BUILD_PARAMS = {
    8'(GROUPS_LOG2), 8'(CELLS_LOG2), 8'(NUM_CLASSES), 8'(NUM_PORTS)
  };
  localparam logic [GROUP_W-1:0] GROUP_MASK = GROUP_W'(NUM_GROUPS - 1);
  localparam logic [MAX_PORTS-1:0] PORT_MASK = MAX_PORTS'((1 << NUM_PORTS) - 1);
  localparam logic [10:0] GLB2_PAGE = 11'h004;
  localparam logic [9:0] WD_STATE_PAGE = 10'h003;
  localparam int unsigned RD_VALID_BIT = 31;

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
    REG_PEND_RESERVE  = 4'd10,
    REG_PEND_USED     = 4'd11,
    REG_FREE_COUNT    = 4'd12,
    REG_SHARED_USED   = 4'd13,
    REG_HEADROOM_USED = 4'd14,
    REG_DESC_USED     = 4'd15
  } reg_e;

  // second global page, from 0x0080
  typedef enum logic [2:0] {
    REG_PEND_WATERMARK = 3'd0,
    REG_GRP_INDEX      = 3'd1,
    REG_GRP_PORTS      = 3'd2,
    REG_GRP_CMD        = 3'd3,
    REG_GRP_RD_DATA    = 3'd4,
    REG_WD_PRESCALE    = 3'd5,
    REG_WD_STORM_COUNT = 3'd6,
    REG_ERROR_STATUS   = 3'd7
  } reg2_e;

  typedef enum logic [2:0] {
    IRQ_INIT_DONE     = 3'd0,
    IRQ_FLUSH_DONE    = 3'd1,
    IRQ_HEADROOM_DROP = 3'd2,
    IRQ_PENDING_FULL  = 3'd3,
    IRQ_WD_STORM      = 3'd4,
    IRQ_WD_RESTORE    = 3'd5,
    IRQ_COUNTER_SAT   = 3'd6,
    IRQ_ERROR         = 3'd7
  } irq_e;

  typedef enum logic [1:0] {
    GRP_CMD_NONE  = 2'd0,
    GRP_CMD_WRITE = 2'd1,
    GRP_CMD_READ  = 2'd2
  } grp_cmd_e;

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
  logic [APB_DATA_W-1:0] wr_bits;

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
  assign wr_bits   = wdata_r & mask_r;
  assign o_pready  = pready_r;
  assign o_pslverr = pready_r && error_r;
  assign o_prdata  = prdata_r;

  // address decode
  logic glb_page;
  logic glb2_page;
  logic wd_state_page;
  reg_e reg_sel;
  reg2_e reg2_sel;
  logic [PORT_W-1:0] wd_state_port;
  logic glb_hit;
  logic glb_read_only;
  logic cfg_hit;
  logic sch_hit;
  logic cnt_hit;
  logic cnt_read_only;

  assign glb_page = addr_r[APB_ADDR_W-1:6] == '0;
  assign glb2_page = addr_r[APB_ADDR_W-1:5] == GLB2_PAGE;
  assign wd_state_page = addr_r[APB_ADDR_W-1:6] == WD_STATE_PAGE;
  assign reg_sel = reg_e'(addr_r[5:2]);
  assign reg2_sel = reg2_e'(addr_r[4:2]);
  assign wd_state_port = addr_r[5:2];

  always_comb begin
    glb_hit = 1'b0;
    glb_read_only = 1'b0;
    if (glb_page) begin
      unique case (reg_sel)
        REG_ID, REG_PARAMS, REG_STATUS, REG_FLUSH_DONE, REG_PEND_USED, REG_FREE_COUNT,
            REG_SHARED_USED, REG_HEADROOM_USED, REG_DESC_USED: begin
          glb_hit = 1'b1;
          glb_read_only = 1'b1;
        end
        REG_CTRL, REG_IRQ_STATUS, REG_IRQ_MASK, REG_FLUSH: glb_hit = 1'b1;
        default: ;
      endcase
    end
    if (glb2_page) begin
      unique case (reg2_sel)
        REG_GRP_RD_DATA: begin
          glb_hit = 1'b1;
          glb_read_only = 1'b1;
        end
        REG_GRP_INDEX, REG_GRP_PORTS, REG_GRP_CMD, REG_ERROR_STATUS: glb_hit = 1'b1;
        default: ;
      endcase
    end
    if (wd_state_page) begin
      glb_hit = 1'b1;
      glb_read_only = 1'b1;
    end
  end

  // checked in the first access cycle, when addr_r holds the setup address
  logic mapped;
  logic read_only;

  assign mapped = glb_hit || cfg_hit || sch_hit || cnt_hit;
  assign read_only = glb_read_only || cnt_read_only;
  assign error_nxt = !mapped || (i_pwrite && read_only);

  // global writes
  logic commit;
  logic glb_write;
  logic glb2_write;
  logic [NUM_PORTS-1:0] flush_r;
  logic [NUM_PORTS-1:0] flush_nxt;
  logic [NUM_IRQS-1:0] irq_mask_r;
  logic [NUM_IRQS-1:0] irq_mask_nxt;
  logic [NUM_IRQS-1:0] irq_clear;
  logic [ERROR_W-1:0] error_clear;

  assign glb_write = wr_valid && glb_page;
  assign glb2_write = wr_valid && glb2_page;
  assign commit = glb_write && reg_sel == REG_CTRL && wr_bits[0];
  assign irq_clear = glb_write && reg_sel == REG_IRQ_STATUS ? NUM_IRQS'(wr_bits) : '0;
  assign error_clear = glb2_write && reg2_sel == REG_ERROR_STATUS ? ERROR_W'(wr_bits) : '0;

  always_comb begin
    flush_nxt = flush_r;
    irq_mask_nxt = irq_mask_r;
    if (glb_write && reg_sel == REG_FLUSH) begin
      flush_nxt = NUM_PORTS'((32'(flush_r) & ~mask_r) | wr_bits);
    end
    if (glb_write && reg_sel == REG_IRQ_MASK) begin
      irq_mask_nxt = NUM_IRQS'((32'(irq_mask_r) & ~mask_r) | wr_bits);
    end
  end

  // group table commands
  logic [GROUP_W-1:0] grp_index_r;
  logic [GROUP_W-1:0] grp_index_nxt;
  logic [MAX_PORTS-1:0] grp_ports_r;
  logic [MAX_PORTS-1:0] grp_ports_nxt;
  grp_cmd_e grp_cmd;
  tn_grp_wr_t grp_wr_r;
  tn_grp_wr_t grp_wr_nxt;
  tn_grp_rd_t grp_rd_r;
  tn_grp_rd_t grp_rd_nxt;
  logic grp_rd_wait_r;
  logic grp_rd_wait_nxt;
  logic grp_rd_valid_r;
  logic grp_rd_valid_nxt;
  logic [MAX_PORTS-1:0] grp_rd_data_r;
  logic [MAX_PORTS-1:0] grp_rd_data_nxt;

  // Table commands are dropped until the initialization sweep has cleared the
  // table, because tn_mcr takes no table access before then.
  assign grp_cmd = glb2_write && reg2_sel == REG_GRP_CMD && i_init_done
      ? grp_cmd_e'(wr_bits[1:0]) : GRP_CMD_NONE;

  always_comb begin
    grp_index_nxt = grp_index_r;
    grp_ports_nxt = grp_ports_r;
    if (glb2_write && reg2_sel == REG_GRP_INDEX) begin
      grp_index_nxt = GROUP_W'((32'(grp_index_r) & ~mask_r) | wr_bits) & GROUP_MASK;
    end
    if (glb2_write && reg2_sel == REG_GRP_PORTS) begin
      grp_ports_nxt = MAX_PORTS'((32'(grp_ports_r) & ~mask_r) | wr_bits) & PORT_MASK;
    end

    grp_wr_nxt = '{valid: grp_cmd == GRP_CMD_WRITE, group: grp_index_r, ports: grp_ports_r};
    grp_rd_nxt = '{valid: grp_cmd == GRP_CMD_READ && !grp_rd_wait_r, group: grp_index_r};

    grp_rd_wait_nxt = grp_rd_wait_r;
    grp_rd_valid_nxt = grp_rd_valid_r;
    grp_rd_data_nxt = grp_rd_data_r;
    if (grp_rd_nxt.valid) begin
      grp_rd_wait_nxt  = 1'b1;
      grp_rd_valid_nxt = 1'b0;
    end
    if (i_grp_rd_ack && grp_rd_wait_r) begin
      grp_rd_wait_nxt  = 1'b0;
      grp_rd_valid_nxt = 1'b1;
      grp_rd_data_nxt  = i_grp_rd_data & PORT_MASK;
    end
  end

  assign o_grp_wr = grp_wr_r;
  assign o_grp_rd_req = grp_rd_r;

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

  // lossless lookup of pending-full drops through the active profile selects
  logic [1:0] pend_full_lossless;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      pend_full_lossless[l] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int g = 0; g < NUM_CLASSES; g++) begin
          if (i_drop_evt[l].port == PORT_W'(p) && i_drop_evt[l].pg == CLASS_W'(g)) begin
            pend_full_lossless[l] |= o_pg_cfg[o_pg_profile[p][g]].lossless;
          end
        end
      end
      pend_full_lossless[l] &= i_drop_evt[l].valid && i_drop_evt[l].reason == DROP_PENDING_FULL;
    end
  end

  // interrupts
  logic init_done_r;
  logic cnt_saturated;
  logic [NUM_IRQS-1:0] irq_set;
  logic [NUM_IRQS-1:0] irq_status_r;
  logic [NUM_IRQS-1:0] irq_status_nxt;
  logic [ERROR_W-1:0] error_status_r;
  logic [ERROR_W-1:0] error_status_nxt;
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
    irq_set[IRQ_PENDING_FULL] = |pend_full_lossless;
    irq_set[IRQ_WD_STORM] = |i_wd_storm_evt;
    irq_set[IRQ_WD_RESTORE] = |i_wd_restore_evt;
    irq_set[IRQ_COUNTER_SAT] = cnt_saturated;
    irq_set[IRQ_ERROR] = |i_error;
    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;
    error_status_nxt = (error_status_r & ~error_clear) | i_error;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r        <= '0;
      quiet_r        <= '0;
      flush_done_r   <= '0;
      init_done_r    <= 1'b0;
      irq_status_r   <= '0;
      irq_mask_r     <= '0;
      irq_r          <= 1'b0;
      error_status_r <= '0;
      grp_index_r    <= '0;
      grp_ports_r    <= '0;
      grp_wr_r       <= '0;
      grp_rd_r       <= '0;
      grp_rd_wait_r  <= 1'b0;
      grp_rd_valid_r <= 1'b0;
      grp_rd_data_r  <= '0;
    end else begin
      flush_r        <= flush_nxt;
      quiet_r        <= quiet_nxt;
      flush_done_r   <= flush_done;
      init_done_r    <= i_init_done;
      irq_status_r   <= irq_status_nxt;
      irq_mask_r     <= irq_mask_nxt;
      irq_r          <= |(irq_status_r & irq_mask_r);
      error_status_r <= error_status_nxt;
      grp_index_r    <= grp_index_nxt;
      grp_ports_r    <= grp_ports_nxt;
      grp_wr_r       <= grp_wr_nxt;
      grp_rd_r       <= grp_rd_nxt;
      grp_rd_wait_r  <= grp_rd_wait_nxt;
      grp_rd_valid_r <= grp_rd_valid_nxt;
      grp_rd_data_r  <= grp_rd_data_nxt;
    end
  end

  assign o_flush = flush_r;
  assign o_irq   = irq_r;

  // read, first mux stage
  logic [APB_DATA_W-1:0] glb_rd_r;
  logic [APB_DATA_W-1:0] glb_rd_nxt;
  logic [APB_DATA_W-1:0] cfg_rd;
  logic [APB_DATA_W-1:0] sch_rd;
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
        REG_PEND_USED: glb_rd_nxt = 32'(i_pend_used);
        REG_FREE_COUNT: glb_rd_nxt = 32'(i_free_count);
        REG_SHARED_USED: glb_rd_nxt = 32'(i_shared_used);
        REG_HEADROOM_USED: glb_rd_nxt = 32'(i_headroom_used);
        REG_DESC_USED: glb_rd_nxt = 32'(i_desc_used);
        default: ;
      endcase
    end
    if (glb2_page) begin
      unique case (reg2_sel)
        REG_GRP_INDEX: glb_rd_nxt = 32'(grp_index_r);
        REG_GRP_PORTS: glb_rd_nxt = 32'(grp_ports_r);
        REG_GRP_RD_DATA: begin
          glb_rd_nxt = 32'(grp_rd_data_r);
          glb_rd_nxt[RD_VALID_BIT] = grp_rd_valid_r;
        end
        REG_ERROR_STATUS: glb_rd_nxt = 32'(error_status_r);
        default: ;
      endcase
    end
    if (wd_state_page) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (wd_state_port == PORT_W'(p)) glb_rd_nxt = 32'(i_wd_state[p*NUM_CLASSES+:NUM_CLASSES]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    glb_rd_r <= glb_rd_nxt;
  end

  // second mux stage
  always_comb begin
    prdata_nxt = '0;
    if (state_r == ST_READ && !error_r) prdata_nxt = glb_rd_r | cfg_rd | sch_rd | cnt_rd;
    else if (state_r == ST_RESP) prdata_nxt = prdata_r;
  end

  tn_csr_cfg #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CELLS  (NUM_CELLS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_cfg (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (addr_r),
      .o_hit        (cfg_hit),
      .i_wr_valid   (wr_valid),
      .i_wr_data    (wdata_r),
      .i_wr_mask    (mask_r),
      .i_commit     (commit),
      .o_rd_data    (cfg_rd),
      .o_glb_cfg    (o_glb_cfg),
      .o_pg_cfg     (o_pg_cfg),
      .o_pg_profile (o_pg_profile),
      .o_q_cfg      (o_q_cfg),
      .o_q_profile  (o_q_profile),
      .o_port_shaper(o_port_shaper),
      .o_wd_prescale(o_wd_prescale),
      .o_wd_cfg     (o_wd_cfg)
  );

  tn_csr_sch #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_sch (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_addr    (addr_r),
      .o_hit     (sch_hit),
      .i_wr_valid(wr_valid),
      .i_wr_data (wdata_r),
      .i_wr_mask (mask_r),
      .i_commit  (commit),
      .o_rd_data (sch_rd),
      .o_sch_cfg (o_sch_cfg)
  );

  tn_csr_cnt #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_cnt (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_addr        (addr_r),
      .o_hit         (cnt_hit),
      .o_read_only   (cnt_read_only),
      .i_rd_start    (state_r == ST_IDLE && access && !i_pwrite),
      .i_wr_valid    (wr_valid),
      .i_wr_mask     (mask_r),
      .o_rd_data     (cnt_rd),
      .o_saturated   (cnt_saturated),
      .i_drop_evt    (i_drop_evt),
      .i_disc_evt    (i_disc_evt),
      .i_copy_drop   (i_copy_drop),
      .i_mark_evt    (i_mark_evt),
      .i_wd_storm_evt(i_wd_storm_evt),
      .i_pend_used   (i_pend_used),
      .i_ing_cells   (i_ing_cells),
      .i_ing_desc    (i_ing_desc),
      .i_q_cells     (i_q_cells),
      .i_q_desc      (i_q_desc)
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {glb_hit, cfg_hit, sch_hit, cnt_hit}
  ));

  // flush
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (flush_done & ~flush_r) == '0);

  // group table
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grp_rd_ack |-> grp_rd_wait_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_grp_wr.valid && o_grp_rd_req.valid));

endmodule
