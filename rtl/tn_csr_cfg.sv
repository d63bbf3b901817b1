module tn_csr_cfg
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CELLS   = 32768,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input  logic                                                                 i_clk,
    input  logic                                                                 i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // the byte lane bits of a word address are ignored
    input  logic             [   APB_ADDR_W-1:0]                                 i_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                                 o_hit,
    input  logic                                                                 i_wr_valid,
    input  logic             [   APB_DATA_W-1:0]                                 i_wr_data,
    input  logic             [   APB_DATA_W-1:0]                                 i_wr_mask,
    input  logic                                                                 i_commit,
    output logic             [   APB_DATA_W-1:0]                                 o_rd_data,
    output tn_glb_cfg_t                                                          o_glb_cfg,
    output tn_pg_cfg_t       [ NUM_PROFILES-1:0]                                 o_pg_cfg,
    output logic             [    NUM_PORTS-1:0][NUM_CLASSES-1:0][PROFILE_W-1:0] o_pg_profile,
    output tn_q_cfg_t        [ NUM_PROFILES-1:0]                                 o_q_cfg,
    output logic             [   NUM_QUEUES-1:0][  PROFILE_W-1:0]                o_q_profile,
    output tn_shaper_cfg_t   [    NUM_PORTS-1:0]                                 o_port_shaper,
    output logic             [WD_PRESCALE_W-1:0]                                 o_wd_prescale,
    output tn_wd_class_cfg_t [  NUM_CLASSES-1:0]                                 o_wd_cfg
);

  localparam int unsigned FIELD_W = 3;
  localparam int unsigned MIN_RESET = 16;
  localparam int unsigned RESERVED_RESET = MIN_RESET * NUM_QUEUES + MAX_PKT_CELLS * NUM_PORTS;
  localparam int unsigned SHARED_RESET = NUM_CELLS - RESERVED_RESET;

  localparam logic [11:0] GLB_PAGE = 12'h002;
  localparam logic [13:0] PRESCALE_ADDR = 14'h0025;
  localparam logic [7:0] PG_PAGE = 8'h01;
  localparam logic [7:0] Q_PAGE = 8'h02;
  localparam logic [7:0] PEND_PAGE = 8'h03;
  localparam logic [6:0] PG_SEL_PAGE = 7'h04;
  localparam logic [6:0] Q_SEL_PAGE = 7'h05;
  localparam logic [8:0] WD_PAGE = 9'h018;
  localparam logic [8:0] PORT_SHP_PAGE = 9'h019;

  typedef enum logic [FIELD_W-1:0] {
    PG_LOSSLESS  = 3'd0,
    PG_MIN       = 3'd1,
    PG_HEADROOM  = 3'd2,
    PG_XOFF      = 3'd3,
    PG_XON       = 3'd4,
    PG_ALPHA     = 3'd5,
    PG_DESC_XOFF = 3'd6,
    PG_DESC_XON  = 3'd7
  } pg_field_e;

  typedef enum logic [FIELD_W-1:0] {
    Q_LOSSLESS     = 3'd0,
    Q_MIN          = 3'd1,
    Q_ALPHA_GREEN  = 3'd2,
    Q_ALPHA_YELLOW = 3'd3,
    Q_ALPHA_RED    = 3'd4,
    Q_DESC_MIN     = 3'd5,
    Q_DESC_ALPHA   = 3'd6,
    Q_MARK         = 3'd7
  } q_field_e;

  typedef enum logic [1:0] {
    GLB_SHARED_SIZE  = 2'd0,
    GLB_DESC_RESERVE = 2'd1,
    GLB_PEND_RESERVE = 2'd2
  } glb_field_e;

  typedef enum logic [1:0] {
    WD_CTRL     = 2'd0,
    WD_TIME     = 2'd1,
    WD_RECOVERY = 2'd2
  } wd_field_e;

  // every register under shadow and commit
  typedef struct packed {
    tn_glb_cfg_t                                          glb;
    logic [WD_PRESCALE_W-1:0]                             wd_prescale;
    tn_pg_cfg_t [NUM_PROFILES-1:0]                        pg;
    tn_q_cfg_t [NUM_PROFILES-1:0]                         q;
    logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][PROFILE_W-1:0] pg_profile;
    logic [NUM_QUEUES-1:0][PROFILE_W-1:0]                 q_profile;
    tn_wd_class_cfg_t [NUM_CLASSES-1:0]                   wd;
    tn_shaper_cfg_t [NUM_PORTS-1:0]                       port_shaper;
  } cfg_t;

  localparam tn_pg_cfg_t PG_RESET = '{
      lossless: 1'b0,
      min: COUNT_W'(MIN_RESET),
      headroom: '0,
      xoff: '1,
      xon: '1,
      alpha: ALPHA_W'(ALPHA_ONE),
      desc_xoff: '1,
      desc_xon: '1,
      pend_xoff: '1,
      pend_xon: '1
  };

  localparam tn_q_cfg_t Q_RESET = '{
      lossless: 1'b0,
      min: COUNT_W'(MIN_RESET),
      alpha: {ALPHA_W'(ALPHA_ONE - 2), ALPHA_W'(ALPHA_ONE - 1), ALPHA_W'(ALPHA_ONE)},
      desc_min: COUNT_W'(MIN_RESET),
      desc_alpha: ALPHA_W'(ALPHA_ONE),
      mark: '1
  };

  function automatic cfg_t reset_value();
    cfg_t value;
    value = '0;
    value.glb.shared_size = COUNT_W'(SHARED_RESET);
    value.pg = {NUM_PROFILES{PG_RESET}};
    value.q = {NUM_PROFILES{Q_RESET}};
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        value.pg_profile[p][c] = PROFILE_W'(c);
        value.q_profile[p*NUM_CLASSES+c] = PROFILE_W'(c);
      end
    end
    return value;
  endfunction

  localparam cfg_t CFG_RESET = reset_value();

  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_value,
                                                  input logic [APB_DATA_W-1:0] data,
                                                  input logic [APB_DATA_W-1:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // address decode
  logic glb_hit;
  logic prescale_hit;
  logic pg_hit;
  logic q_hit;
  logic pend_hit;
  logic pg_sel_hit;
  logic q_sel_hit;
  logic wd_hit;
  logic port_shp_hit;
  glb_field_e glb_field;
  logic [PROFILE_W-1:0] profile;
  logic [FIELD_W-1:0] field;
  logic pend_field;
  logic [PORT_W-1:0] sel_port;
  logic [CLASS_W-1:0] sel_class;
  logic [CLASS_W-1:0] wd_class;
  wd_field_e wd_field;
  logic [PORT_W-1:0] shp_port;
  logic shp_field;
  logic [NUM_QUEUES-1:0] sel_entry;

  assign glb_hit = i_addr[15:4] == GLB_PAGE && i_addr[3:2] != 2'd3;
  assign prescale_hit = i_addr[15:2] == PRESCALE_ADDR;
  assign pg_hit = i_addr[15:8] == PG_PAGE;
  assign q_hit = i_addr[15:8] == Q_PAGE;
  assign pend_hit = i_addr[15:8] == PEND_PAGE && i_addr[4:3] == 2'd0;
  assign pg_sel_hit = i_addr[15:9] == PG_SEL_PAGE;
  assign q_sel_hit = i_addr[15:9] == Q_SEL_PAGE;
  assign wd_hit = i_addr[15:7] == WD_PAGE && i_addr[3:2] != 2'd3;
  assign port_shp_hit = i_addr[15:7] == PORT_SHP_PAGE;
  assign glb_field = glb_field_e'(i_addr[3:2]);
  assign profile = i_addr[7:5];
  assign field = i_addr[4:2];
  assign pend_field = i_addr[2];
  assign sel_port = i_addr[8:5];
  assign sel_class = i_addr[4:2];
  assign wd_class = i_addr[6:4];
  assign wd_field = wd_field_e'(i_addr[3:2]);
  assign shp_port = i_addr[6:3];
  assign shp_field = i_addr[2];
  assign o_hit = glb_hit | prescale_hit | pg_hit | q_hit | pend_hit | pg_sel_hit | q_sel_hit
      | wd_hit | port_shp_hit;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        sel_entry[p*NUM_CLASSES+c] = sel_port == PORT_W'(p) && sel_class == CLASS_W'(c);
      end
    end
  end

  // shadow writes
  // The write mask is merged once, into the addressed field as the read mux
  // returns it, so every register only loads the merged word.
  cfg_t shadow_r;
  cfg_t shadow_nxt;
  logic [APB_DATA_W-1:0] rd_data_nxt;
  logic [BURST_W-1:0] wr_word;

  // no field is wider than a burst
  assign wr_word = BURST_W'(merge(rd_data_nxt, i_wr_data, i_wr_mask));

  always_comb begin
    shadow_nxt = shadow_r;

    if (i_wr_valid && glb_hit) begin
      unique case (glb_field)
        GLB_SHARED_SIZE: shadow_nxt.glb.shared_size = COUNT_W'(wr_word);
        GLB_DESC_RESERVE: shadow_nxt.glb.desc_reserve = COUNT_W'(wr_word);
        GLB_PEND_RESERVE: shadow_nxt.glb.pend_reserve = PEND_CNT_W'(wr_word);
        default: ;
      endcase
    end
    if (i_wr_valid && prescale_hit) begin
      shadow_nxt.wd_prescale = WD_PRESCALE_W'(wr_word);
    end

    for (int k = 0; k < NUM_PROFILES; k++) begin
      if (i_wr_valid && pg_hit && profile == PROFILE_W'(k)) begin
        unique case (pg_field_e'(field))
          PG_LOSSLESS: shadow_nxt.pg[k].lossless = 1'(wr_word);
          PG_MIN: shadow_nxt.pg[k].min = COUNT_W'(wr_word);
          PG_HEADROOM: shadow_nxt.pg[k].headroom = COUNT_W'(wr_word);
          PG_XOFF: shadow_nxt.pg[k].xoff = COUNT_W'(wr_word);
          PG_XON: shadow_nxt.pg[k].xon = COUNT_W'(wr_word);
          PG_ALPHA: shadow_nxt.pg[k].alpha = ALPHA_W'(wr_word);
          PG_DESC_XOFF: shadow_nxt.pg[k].desc_xoff = COUNT_W'(wr_word);
          PG_DESC_XON: shadow_nxt.pg[k].desc_xon = COUNT_W'(wr_word);
          default: ;
        endcase
      end

      if (i_wr_valid && pend_hit && profile == PROFILE_W'(k)) begin
        if (pend_field) begin
          shadow_nxt.pg[k].pend_xon = PEND_CNT_W'(wr_word);
        end else begin
          shadow_nxt.pg[k].pend_xoff = PEND_CNT_W'(wr_word);
        end
      end

      if (i_wr_valid && q_hit && profile == PROFILE_W'(k)) begin
        unique case (q_field_e'(field))
          Q_LOSSLESS: shadow_nxt.q[k].lossless = 1'(wr_word);
          Q_MIN: shadow_nxt.q[k].min = COUNT_W'(wr_word);
          Q_ALPHA_GREEN: shadow_nxt.q[k].alpha[COLOR_GREEN] = ALPHA_W'(wr_word);
          Q_ALPHA_YELLOW: shadow_nxt.q[k].alpha[COLOR_YELLOW] = ALPHA_W'(wr_word);
          Q_ALPHA_RED: shadow_nxt.q[k].alpha[COLOR_RED] = ALPHA_W'(wr_word);
          Q_DESC_MIN: shadow_nxt.q[k].desc_min = COUNT_W'(wr_word);
          Q_DESC_ALPHA: shadow_nxt.q[k].desc_alpha = ALPHA_W'(wr_word);
          Q_MARK: shadow_nxt.q[k].mark = COUNT_W'(wr_word);
          default: ;
        endcase
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (i_wr_valid && pg_sel_hit && sel_entry[p*NUM_CLASSES+c]) begin
          shadow_nxt.pg_profile[p][c] = PROFILE_W'(wr_word);
        end
        if (i_wr_valid && q_sel_hit && sel_entry[p*NUM_CLASSES+c]) begin
          shadow_nxt.q_profile[p*NUM_CLASSES+c] = PROFILE_W'(wr_word);
        end
      end
    end

    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (i_wr_valid && wd_hit && wd_class == CLASS_W'(c)) begin
        unique case (wd_field)
          WD_CTRL: begin
            {shadow_nxt.wd[c].drop, shadow_nxt.wd[c].enable} = 2'(wr_word);
          end
          WD_TIME: shadow_nxt.wd[c].time_limit = WD_TIME_W'(wr_word);
          WD_RECOVERY: shadow_nxt.wd[c].recovery = WD_TIME_W'(wr_word);
          default: ;
        endcase
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_wr_valid && port_shp_hit && shp_port == PORT_W'(p)) begin
        if (shp_field) begin
          shadow_nxt.port_shaper[p].burst = BURST_W'(wr_word);
        end else begin
          shadow_nxt.port_shaper[p].rate = RATE_W'(wr_word);
        end
      end
    end
  end

  // active copy
  cfg_t active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= CFG_RESET;
      active_r <= CFG_RESET;
    end else begin
      shadow_r <= shadow_nxt;
      if (i_commit) active_r <= shadow_r;
    end
  end

  assign o_glb_cfg     = active_r.glb;
  assign o_wd_prescale = active_r.wd_prescale;
  assign o_pg_cfg      = active_r.pg;
  assign o_q_cfg       = active_r.q;
  assign o_pg_profile  = active_r.pg_profile;
  assign o_q_profile   = active_r.q_profile;
  assign o_wd_cfg      = active_r.wd;
  assign o_port_shaper = active_r.port_shaper;

  // shadow read, first mux stage, an and-or over one-hot selects
  logic [APB_DATA_W-1:0] rd_data_r;

  always_comb begin
    rd_data_nxt = '0;

    if (glb_hit) begin
      unique case (glb_field)
        GLB_SHARED_SIZE: rd_data_nxt = 32'(shadow_r.glb.shared_size);
        GLB_DESC_RESERVE: rd_data_nxt = 32'(shadow_r.glb.desc_reserve);
        GLB_PEND_RESERVE: rd_data_nxt = 32'(shadow_r.glb.pend_reserve);
        default: ;
      endcase
    end
    if (prescale_hit) rd_data_nxt = 32'(shadow_r.wd_prescale);

    for (int k = 0; k < NUM_PROFILES; k++) begin
      if (pg_hit && profile == PROFILE_W'(k)) begin
        unique case (pg_field_e'(field))
          PG_LOSSLESS: rd_data_nxt = 32'(shadow_r.pg[k].lossless);
          PG_MIN: rd_data_nxt = 32'(shadow_r.pg[k].min);
          PG_HEADROOM: rd_data_nxt = 32'(shadow_r.pg[k].headroom);
          PG_XOFF: rd_data_nxt = 32'(shadow_r.pg[k].xoff);
          PG_XON: rd_data_nxt = 32'(shadow_r.pg[k].xon);
          PG_ALPHA: rd_data_nxt = 32'(shadow_r.pg[k].alpha);
          PG_DESC_XOFF: rd_data_nxt = 32'(shadow_r.pg[k].desc_xoff);
          PG_DESC_XON: rd_data_nxt = 32'(shadow_r.pg[k].desc_xon);
          default: ;
        endcase
      end
      if (pend_hit && profile == PROFILE_W'(k)) begin
        rd_data_nxt = pend_field ? 32'(shadow_r.pg[k].pend_xon) : 32'(shadow_r.pg[k].pend_xoff);
      end
      if (q_hit && profile == PROFILE_W'(k)) begin
        unique case (q_field_e'(field))
          Q_LOSSLESS: rd_data_nxt = 32'(shadow_r.q[k].lossless);
          Q_MIN: rd_data_nxt = 32'(shadow_r.q[k].min);
          Q_ALPHA_GREEN: rd_data_nxt = 32'(shadow_r.q[k].alpha[COLOR_GREEN]);
          Q_ALPHA_YELLOW: rd_data_nxt = 32'(shadow_r.q[k].alpha[COLOR_YELLOW]);
          Q_ALPHA_RED: rd_data_nxt = 32'(shadow_r.q[k].alpha[COLOR_RED]);
          Q_DESC_MIN: rd_data_nxt = 32'(shadow_r.q[k].desc_min);
          Q_DESC_ALPHA: rd_data_nxt = 32'(shadow_r.q[k].desc_alpha);
          Q_MARK: rd_data_nxt = 32'(shadow_r.q[k].mark);
          default: ;
        endcase
      end
    end

    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (wd_hit && wd_class == CLASS_W'(c)) begin
        unique case (wd_field)
          WD_CTRL: rd_data_nxt = 32'({shadow_r.wd[c].drop, shadow_r.wd[c].enable});
          WD_TIME: rd_data_nxt = 32'(shadow_r.wd[c].time_limit);
          WD_RECOVERY: rd_data_nxt = 32'(shadow_r.wd[c].recovery);
          default: ;
        endcase
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_data_nxt |= {APB_DATA_W{port_shp_hit && shp_port == PORT_W'(p) && !shp_field}}
          & 32'(shadow_r.port_shaper[p].rate);
      rd_data_nxt |= {APB_DATA_W{port_shp_hit && shp_port == PORT_W'(p) && shp_field}}
          & 32'(shadow_r.port_shaper[p].burst);
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        rd_data_nxt |= {APB_DATA_W{pg_sel_hit && sel_entry[p*NUM_CLASSES+c]}}
            & 32'(shadow_r.pg_profile[p][c]);
        rd_data_nxt |= {APB_DATA_W{q_sel_hit && sel_entry[p*NUM_CLASSES+c]}}
            & 32'(shadow_r.q_profile[p*NUM_CLASSES+c]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rd_data_r <= rd_data_nxt;
  end

  assign o_rd_data = rd_data_r;

  // commit copies the whole shadow set at once
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |=> active_r == $past(
      shadow_r
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit |=> $stable(active_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {glb_hit, prescale_hit, pg_hit, q_hit, pend_hit, pg_sel_hit, q_sel_hit, wd_hit, port_shp_hit}
  ));

endmodule
