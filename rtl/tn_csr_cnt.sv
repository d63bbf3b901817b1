module tn_csr_cnt
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // the byte lane bits of a word address are ignored
    input  logic         [APB_ADDR_W-1:0]                               i_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                        o_hit,
    output logic                                                        o_read_only,
    input  logic                                                        i_wr_valid,
    input  logic         [APB_DATA_W-1:0]                               i_wr_mask,
    output logic         [APB_DATA_W-1:0]                               o_rd_data,
    input  tn_drop_evt_t [           1:0]                               i_drop_evt,
    input  tn_drop_evt_t [           1:0]                               i_disc_evt,
    input  tn_mark_evt_t [           1:0]                               i_mark_evt,
    input  logic         [ NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] i_ing_cells,
    input  logic         [ NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] i_ing_desc,
    input  logic         [NUM_QUEUES-1:0][    COUNT_W-1:0]              i_q_cells,
    input  logic         [NUM_QUEUES-1:0][    COUNT_W-1:0]              i_q_desc
);

  localparam int unsigned NUM_LANES = 4;
  localparam int unsigned INC_W = $clog2(NUM_LANES + 1);
  localparam int unsigned MARK_INC_W = 2;
  localparam int unsigned REASON_W = $bits(tn_drop_e);
  localparam int unsigned PAGE_W = APB_ADDR_W - 9;

  localparam logic [9:0] DROP_PAGE = 10'h001;

  typedef enum logic [PAGE_W-1:0] {
    PAGE_ING_CELLS = 7'h08,
    PAGE_ING_DESC  = 7'h09,
    PAGE_Q_CELLS   = 7'h10,
    PAGE_Q_DESC    = 7'h11,
    PAGE_Q_DROP    = 7'h12,
    PAGE_Q_MARK    = 7'h13,
    PAGE_Q_WMARK   = 7'h14
  } page_e;

  // address decode
  logic drop_hit;
  logic [REASON_W-1:0] reason;
  logic [PAGE_W-1:0] page;
  logic [PORT_W-1:0] port;
  logic [CLASS_W-1:0] class_idx;
  logic queue_page;
  logic clear;

  assign drop_hit = i_addr[15:6] == DROP_PAGE;
  assign reason = i_addr[5:2];
  assign page = i_addr[15:9];
  assign port = i_addr[8:5];
  assign class_idx = i_addr[4:2];

  always_comb begin
    queue_page  = 1'b0;
    o_read_only = 1'b0;
    unique case (page)
      PAGE_ING_CELLS, PAGE_ING_DESC, PAGE_Q_CELLS, PAGE_Q_DESC: o_read_only = 1'b1;
      PAGE_Q_DROP, PAGE_Q_MARK, PAGE_Q_WMARK: queue_page = 1'b1;
      default: ;
    endcase
  end

  assign o_hit = drop_hit | o_read_only | queue_page;
  assign clear = i_wr_valid && (|i_wr_mask);

  // event decode
  tn_drop_evt_t [NUM_LANES-1:0] lanes;
  logic [NUM_DROP_REASONS-1:0][INC_W-1:0] reason_inc_r;
  logic [NUM_DROP_REASONS-1:0][INC_W-1:0] reason_inc_nxt;
  logic [NUM_QUEUES-1:0][INC_W-1:0] drop_inc_r;
  logic [NUM_QUEUES-1:0][INC_W-1:0] drop_inc_nxt;
  logic [NUM_QUEUES-1:0][MARK_INC_W-1:0] mark_inc_r;
  logic [NUM_QUEUES-1:0][MARK_INC_W-1:0] mark_inc_nxt;

  assign lanes = {i_disc_evt, i_drop_evt};

  always_comb begin
    for (int r = 0; r < NUM_DROP_REASONS; r++) begin
      reason_inc_nxt[r] = '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (lanes[l].valid && lanes[l].reason == tn_drop_e'(r)) begin
          reason_inc_nxt[r] = reason_inc_nxt[r] + INC_W'(1);
        end
      end
    end

    for (int q = 0; q < NUM_QUEUES; q++) begin
      drop_inc_nxt[q] = '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (lanes[l].valid && lanes[l].queue_valid && lanes[l].qid == QUEUE_W'(q)) begin
          drop_inc_nxt[q] = drop_inc_nxt[q] + INC_W'(1);
        end
      end
      mark_inc_nxt[q] = '0;
      for (int l = 0; l < 2; l++) begin
        if (i_mark_evt[l].ports[q/NUM_CLASSES] && i_mark_evt[l].tc == CLASS_W'(q % NUM_CLASSES)) begin
          mark_inc_nxt[q] = mark_inc_nxt[q] + MARK_INC_W'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reason_inc_r <= '0;
      drop_inc_r   <= '0;
      mark_inc_r   <= '0;
    end else begin
      reason_inc_r <= reason_inc_nxt;
      drop_inc_r   <= drop_inc_nxt;
      mark_inc_r   <= mark_inc_nxt;
    end
  end

  // clears, indexed by port * 8 + class in every build
  logic [NUM_DROP_REASONS-1:0] reason_clear;
  logic [NUM_QUEUES-1:0] drop_clear;
  logic [NUM_QUEUES-1:0] mark_clear;
  logic [NUM_QUEUES-1:0] wmark_clear;
  logic [NUM_QUEUES-1:0] queue_sel;

  always_comb begin
    for (int r = 0; r < NUM_DROP_REASONS; r++) begin
      reason_clear[r] = clear && drop_hit && reason == REASON_W'(r);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        queue_sel[p*NUM_CLASSES+c] = port == PORT_W'(p) && class_idx == CLASS_W'(c);
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      drop_clear[q]  = clear && queue_sel[q] && page == PAGE_Q_DROP;
      mark_clear[q]  = clear && queue_sel[q] && page == PAGE_Q_MARK;
      wmark_clear[q] = clear && queue_sel[q] && page == PAGE_Q_WMARK;
    end
  end

  // counters
  // An event and a clear in one cycle leave the event counted, so no event is lost.
  logic [NUM_DROP_REASONS-1:0][APB_DATA_W-1:0] reason_count_r;
  logic [NUM_DROP_REASONS-1:0][APB_DATA_W-1:0] reason_count_nxt;
  logic [NUM_QUEUES-1:0][APB_DATA_W-1:0] drop_count_r;
  logic [NUM_QUEUES-1:0][APB_DATA_W-1:0] drop_count_nxt;
  logic [NUM_QUEUES-1:0][APB_DATA_W-1:0] mark_count_r;
  logic [NUM_QUEUES-1:0][APB_DATA_W-1:0] mark_count_nxt;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] wmark_r;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] wmark_nxt;

  always_comb begin
    for (int r = 0; r < NUM_DROP_REASONS; r++) begin
      reason_count_nxt[r] = reason_clear[r] ? '0 : reason_count_r[r];
      reason_count_nxt[r] = reason_count_nxt[r] + APB_DATA_W'(reason_inc_r[r]);
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      drop_count_nxt[q] = (drop_clear[q] ? '0 : drop_count_r[q]) + APB_DATA_W'(drop_inc_r[q]);
      mark_count_nxt[q] = (mark_clear[q] ? '0 : mark_count_r[q]) + APB_DATA_W'(mark_inc_r[q]);
      if (wmark_clear[q] || i_q_cells[q] > wmark_r[q]) wmark_nxt[q] = i_q_cells[q];
      else wmark_nxt[q] = wmark_r[q];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reason_count_r <= '0;
      drop_count_r   <= '0;
      mark_count_r   <= '0;
      wmark_r        <= '0;
    end else begin
      reason_count_r <= reason_count_nxt;
      drop_count_r   <= drop_count_nxt;
      mark_count_r   <= mark_count_nxt;
      wmark_r        <= wmark_nxt;
    end
  end

  // read, first mux stage
  logic [APB_DATA_W-1:0] rd_data_r;
  logic [APB_DATA_W-1:0] rd_data_nxt;

  always_comb begin
    rd_data_nxt = '0;
    if (drop_hit) begin
      for (int r = 0; r < NUM_DROP_REASONS; r++) begin
        if (reason == REASON_W'(r)) rd_data_nxt = reason_count_r[r];
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (queue_sel[p*NUM_CLASSES+c]) begin
          unique case (page)
            PAGE_ING_CELLS: rd_data_nxt = 32'(i_ing_cells[p][c]);
            PAGE_ING_DESC: rd_data_nxt = 32'(i_ing_desc[p][c]);
            PAGE_Q_CELLS: rd_data_nxt = 32'(i_q_cells[p*NUM_CLASSES+c]);
            PAGE_Q_DESC: rd_data_nxt = 32'(i_q_desc[p*NUM_CLASSES+c]);
            PAGE_Q_DROP: rd_data_nxt = drop_count_r[p*NUM_CLASSES+c];
            PAGE_Q_MARK: rd_data_nxt = mark_count_r[p*NUM_CLASSES+c];
            PAGE_Q_WMARK: rd_data_nxt = 32'(wmark_r[p*NUM_CLASSES+c]);
            default: ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rd_data_r <= rd_data_nxt;
  end

  assign o_rd_data = rd_data_r;

  // event lanes
  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(lanes[l].valid && lanes[l].queue_valid) || 32'(lanes[l].qid) < NUM_QUEUES);
  end
  for (genvar l = 0; l < 2; l++) begin : gen_mark_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_mark_evt[l].ports & ~MAX_PORTS'((1 << NUM_PORTS) - 1)) == '0);
  end

  // watermark bounds the cell count
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : gen_queue_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> wmark_r[q] >= $past(
        i_q_cells[q]
    ));
  end

endmodule
