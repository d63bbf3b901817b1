module tn_csr_cfg
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CELLS   = 32768,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // the byte lane bits of a word address are ignored
    input  logic        [ APB_ADDR_W-1:0] i_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          o_hit,
    input  logic                          i_wr_valid,
    input  logic        [ APB_DATA_W-1:0] i_wr_data,
    input  logic        [ APB_DATA_W-1:0] i_wr_mask,
    input  logic                          i_commit,
    output logic        [ APB_DATA_W-1:0] o_rd_data,
    output tn_pg_cfg_t  [NUM_CLASSES-1:0] o_pg_cfg,
    output tn_q_cfg_t   [NUM_CLASSES-1:0] o_q_cfg,
    output tn_glb_cfg_t                   o_glb_cfg,
    output tn_sch_cfg_t [ NUM_QUEUES-1:0] o_sch_cfg
);

  localparam int unsigned FIELD_W = 3;
  localparam int unsigned MIN_RESET = 16;
  localparam int unsigned QUANTUM_RESET = 1536;
  localparam int unsigned RESERVED_RESET = MIN_RESET * NUM_QUEUES + MAX_PKT_CELLS * NUM_PORTS;
  localparam int unsigned SHARED_RESET = NUM_CELLS - RESERVED_RESET;

  localparam logic [7:0] PG_PAGE = 8'h01;
  localparam logic [7:0] Q_PAGE = 8'h02;
  localparam logic [5:0] SCH_PAGE = 6'h01;
  localparam logic [12:0] GLB_PAGE = 13'h0004;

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

  localparam tn_glb_cfg_t GLB_RESET = '{
      shared_size: COUNT_W'(SHARED_RESET),
      desc_reserve: '0,
      pend_reserve: '0
  };

  localparam tn_sch_cfg_t SCH_RESET = '{
      quantum: QUANTUM_W'(QUANTUM_RESET),
      group: '0,
      min_shaper: '0,
      max_shaper: '0
  };

  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_value,
                                                  input logic [APB_DATA_W-1:0] data,
                                                  input logic [APB_DATA_W-1:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // address decode
  logic pg_hit;
  logic q_hit;
  logic sch_hit;
  logic glb_hit;
  logic [CLASS_W-1:0] entry;
  logic [FIELD_W-1:0] field;
  logic [PORT_W-1:0] sch_port;
  logic [CLASS_W-1:0] sch_class;
  logic sch_field;
  logic glb_field;

  assign pg_hit = i_addr[15:8] == PG_PAGE;
  assign q_hit = i_addr[15:8] == Q_PAGE;
  assign sch_hit = i_addr[15:10] == SCH_PAGE;
  assign glb_hit = i_addr[15:3] == GLB_PAGE;
  assign entry = i_addr[7:5];
  assign field = i_addr[4:2];
  assign sch_port = i_addr[9:6];
  assign sch_class = i_addr[5:3];
  assign sch_field = i_addr[2];
  assign glb_field = i_addr[2];
  assign o_hit = pg_hit | q_hit | sch_hit | glb_hit;

  // shadow writes
  tn_pg_cfg_t [NUM_CLASSES-1:0] pg_shadow_r;
  tn_pg_cfg_t [NUM_CLASSES-1:0] pg_shadow_nxt;
  tn_q_cfg_t [NUM_CLASSES-1:0] q_shadow_r;
  tn_q_cfg_t [NUM_CLASSES-1:0] q_shadow_nxt;
  tn_glb_cfg_t glb_shadow_r;
  tn_glb_cfg_t glb_shadow_nxt;
  tn_sch_cfg_t [NUM_QUEUES-1:0] sch_shadow_r;
  tn_sch_cfg_t [NUM_QUEUES-1:0] sch_shadow_nxt;

  always_comb begin
    pg_shadow_nxt = pg_shadow_r;
    for (int g = 0; g < NUM_CLASSES; g++) begin
      if (i_wr_valid && pg_hit && entry == CLASS_W'(g)) begin
        unique case (pg_field_e'(field))
          PG_LOSSLESS:
          pg_shadow_nxt[g].lossless = 1'(merge(32'(pg_shadow_r[g].lossless), i_wr_data, i_wr_mask));
          PG_MIN:
          pg_shadow_nxt[g].min = COUNT_W'(merge(32'(pg_shadow_r[g].min), i_wr_data, i_wr_mask));
          PG_HEADROOM:
          pg_shadow_nxt[g].headroom =
              COUNT_W'(merge(32'(pg_shadow_r[g].headroom), i_wr_data, i_wr_mask));
          PG_XOFF:
          pg_shadow_nxt[g].xoff = COUNT_W'(merge(32'(pg_shadow_r[g].xoff), i_wr_data, i_wr_mask));
          PG_XON:
          pg_shadow_nxt[g].xon = COUNT_W'(merge(32'(pg_shadow_r[g].xon), i_wr_data, i_wr_mask));
          PG_ALPHA:
          pg_shadow_nxt[g].alpha = ALPHA_W'(merge(32'(pg_shadow_r[g].alpha), i_wr_data, i_wr_mask));
          PG_DESC_XOFF:
          pg_shadow_nxt[g].desc_xoff =
              COUNT_W'(merge(32'(pg_shadow_r[g].desc_xoff), i_wr_data, i_wr_mask));
          PG_DESC_XON:
          pg_shadow_nxt[g].desc_xon =
              COUNT_W'(merge(32'(pg_shadow_r[g].desc_xon), i_wr_data, i_wr_mask));
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    q_shadow_nxt = q_shadow_r;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (i_wr_valid && q_hit && entry == CLASS_W'(c)) begin
        unique case (q_field_e'(field))
          Q_LOSSLESS:
          q_shadow_nxt[c].lossless = 1'(merge(32'(q_shadow_r[c].lossless), i_wr_data, i_wr_mask));
          Q_MIN:
          q_shadow_nxt[c].min = COUNT_W'(merge(32'(q_shadow_r[c].min), i_wr_data, i_wr_mask));
          Q_ALPHA_GREEN:
          q_shadow_nxt[c].alpha[COLOR_GREEN] =
              ALPHA_W'(merge(32'(q_shadow_r[c].alpha[COLOR_GREEN]), i_wr_data, i_wr_mask));
          Q_ALPHA_YELLOW:
          q_shadow_nxt[c].alpha[COLOR_YELLOW] =
              ALPHA_W'(merge(32'(q_shadow_r[c].alpha[COLOR_YELLOW]), i_wr_data, i_wr_mask));
          Q_ALPHA_RED:
          q_shadow_nxt[c].alpha[COLOR_RED] =
              ALPHA_W'(merge(32'(q_shadow_r[c].alpha[COLOR_RED]), i_wr_data, i_wr_mask));
          Q_DESC_MIN:
          q_shadow_nxt[c].desc_min =
              COUNT_W'(merge(32'(q_shadow_r[c].desc_min), i_wr_data, i_wr_mask));
          Q_DESC_ALPHA:
          q_shadow_nxt[c].desc_alpha =
              ALPHA_W'(merge(32'(q_shadow_r[c].desc_alpha), i_wr_data, i_wr_mask));
          Q_MARK:
          q_shadow_nxt[c].mark = COUNT_W'(merge(32'(q_shadow_r[c].mark), i_wr_data, i_wr_mask));
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    glb_shadow_nxt = glb_shadow_r;
    if (i_wr_valid && glb_hit) begin
      if (glb_field) begin
        glb_shadow_nxt.desc_reserve =
            COUNT_W'(merge(32'(glb_shadow_r.desc_reserve), i_wr_data, i_wr_mask));
      end else begin
        glb_shadow_nxt.shared_size =
            COUNT_W'(merge(32'(glb_shadow_r.shared_size), i_wr_data, i_wr_mask));
      end
    end
  end

  // scheduler entries are addressed by port * 8 + class in every build
  always_comb begin
    sch_shadow_nxt = sch_shadow_r;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (i_wr_valid && sch_hit && sch_port == PORT_W'(p) && sch_class == CLASS_W'(c)) begin
          if (sch_field) begin
            sch_shadow_nxt[p*NUM_CLASSES+c].group =
                CLASS_W'(merge(32'(sch_shadow_r[p*NUM_CLASSES+c].group), i_wr_data, i_wr_mask));
          end else begin
            sch_shadow_nxt[p*NUM_CLASSES+c].quantum =
                QUANTUM_W'(merge(32'(sch_shadow_r[p*NUM_CLASSES+c].quantum), i_wr_data, i_wr_mask));
          end
        end
      end
    end
  end

  // active copy
  tn_pg_cfg_t [NUM_CLASSES-1:0] pg_active_r;
  tn_pg_cfg_t [NUM_CLASSES-1:0] pg_active_nxt;
  tn_q_cfg_t [NUM_CLASSES-1:0] q_active_r;
  tn_q_cfg_t [NUM_CLASSES-1:0] q_active_nxt;
  tn_glb_cfg_t glb_active_r;
  tn_glb_cfg_t glb_active_nxt;
  tn_sch_cfg_t [NUM_QUEUES-1:0] sch_active_r;
  tn_sch_cfg_t [NUM_QUEUES-1:0] sch_active_nxt;

  assign pg_active_nxt  = i_commit ? pg_shadow_r : pg_active_r;
  assign q_active_nxt   = i_commit ? q_shadow_r : q_active_r;
  assign glb_active_nxt = i_commit ? glb_shadow_r : glb_active_r;
  assign sch_active_nxt = i_commit ? sch_shadow_r : sch_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pg_shadow_r  <= {NUM_CLASSES{PG_RESET}};
      q_shadow_r   <= {NUM_CLASSES{Q_RESET}};
      glb_shadow_r <= GLB_RESET;
      sch_shadow_r <= {NUM_QUEUES{SCH_RESET}};
      pg_active_r  <= {NUM_CLASSES{PG_RESET}};
      q_active_r   <= {NUM_CLASSES{Q_RESET}};
      glb_active_r <= GLB_RESET;
      sch_active_r <= {NUM_QUEUES{SCH_RESET}};
    end else begin
      pg_shadow_r  <= pg_shadow_nxt;
      q_shadow_r   <= q_shadow_nxt;
      glb_shadow_r <= glb_shadow_nxt;
      sch_shadow_r <= sch_shadow_nxt;
      pg_active_r  <= pg_active_nxt;
      q_active_r   <= q_active_nxt;
      glb_active_r <= glb_active_nxt;
      sch_active_r <= sch_active_nxt;
    end
  end

  assign o_pg_cfg  = pg_active_r;
  assign o_q_cfg   = q_active_r;
  assign o_glb_cfg = glb_active_r;
  assign o_sch_cfg = sch_active_r;

  // shadow read, first mux stage
  logic [APB_DATA_W-1:0] rd_data_r;
  logic [APB_DATA_W-1:0] rd_data_nxt;

  always_comb begin
    rd_data_nxt = '0;
    for (int g = 0; g < NUM_CLASSES; g++) begin
      if (pg_hit && entry == CLASS_W'(g)) begin
        unique case (pg_field_e'(field))
          PG_LOSSLESS: rd_data_nxt = 32'(pg_shadow_r[g].lossless);
          PG_MIN: rd_data_nxt = 32'(pg_shadow_r[g].min);
          PG_HEADROOM: rd_data_nxt = 32'(pg_shadow_r[g].headroom);
          PG_XOFF: rd_data_nxt = 32'(pg_shadow_r[g].xoff);
          PG_XON: rd_data_nxt = 32'(pg_shadow_r[g].xon);
          PG_ALPHA: rd_data_nxt = 32'(pg_shadow_r[g].alpha);
          PG_DESC_XOFF: rd_data_nxt = 32'(pg_shadow_r[g].desc_xoff);
          PG_DESC_XON: rd_data_nxt = 32'(pg_shadow_r[g].desc_xon);
          default: ;
        endcase
      end
      if (q_hit && entry == CLASS_W'(g)) begin
        unique case (q_field_e'(field))
          Q_LOSSLESS: rd_data_nxt = 32'(q_shadow_r[g].lossless);
          Q_MIN: rd_data_nxt = 32'(q_shadow_r[g].min);
          Q_ALPHA_GREEN: rd_data_nxt = 32'(q_shadow_r[g].alpha[COLOR_GREEN]);
          Q_ALPHA_YELLOW: rd_data_nxt = 32'(q_shadow_r[g].alpha[COLOR_YELLOW]);
          Q_ALPHA_RED: rd_data_nxt = 32'(q_shadow_r[g].alpha[COLOR_RED]);
          Q_DESC_MIN: rd_data_nxt = 32'(q_shadow_r[g].desc_min);
          Q_DESC_ALPHA: rd_data_nxt = 32'(q_shadow_r[g].desc_alpha);
          Q_MARK: rd_data_nxt = 32'(q_shadow_r[g].mark);
          default: ;
        endcase
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (sch_hit && sch_port == PORT_W'(p) && sch_class == CLASS_W'(c)) begin
          rd_data_nxt = sch_field ? 32'(sch_shadow_r[p*NUM_CLASSES+c].group)
              : 32'(sch_shadow_r[p*NUM_CLASSES+c].quantum);
        end
      end
    end

    if (glb_hit) begin
      rd_data_nxt = glb_field ? 32'(glb_shadow_r.desc_reserve) : 32'(glb_shadow_r.shared_size);
    end
  end

  always_ff @(posedge i_clk) begin
    rd_data_r <= rd_data_nxt;
  end

  assign o_rd_data = rd_data_r;

  // commit copies the whole shadow set at once
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |=> pg_active_r == $past(
      pg_shadow_r
  ) && q_active_r == $past(
      q_shadow_r
  ) && glb_active_r == $past(
      glb_shadow_r
  ) && sch_active_r == $past(
      sch_shadow_r
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit |=> $stable(
      pg_active_r
  ) && $stable(
      q_active_r
  ) && $stable(
      glb_active_r
  ) && $stable(
      sch_active_r
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {pg_hit, q_hit, sch_hit, glb_hit}
  ));

endmodule
