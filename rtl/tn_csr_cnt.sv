module tn_csr_cnt
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input  logic                                                         i_clk,
    input  logic                                                         i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // the byte lane bits of a word address are ignored
    input  logic          [APB_ADDR_W-1:0]                               i_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                         o_hit,
    output logic                                                         o_read_only,
    input  logic                                                         i_rd_start,
    input  logic                                                         i_wr_valid,
    input  logic          [APB_DATA_W-1:0]                               i_wr_mask,
    output logic          [APB_DATA_W-1:0]                               o_rd_data,
    output logic                                                         o_saturated,
    input  tn_drop_evt_t  [           1:0]                               i_drop_evt,
    input  tn_drop_evt_t  [           1:0]                               i_disc_evt,
    input  tn_copy_drop_t [           1:0]                               i_copy_drop,
    input  tn_mark_evt_t  [           1:0]                               i_mark_evt,
    input  logic          [NUM_QUEUES-1:0]                               i_wd_storm_evt,
    input  logic          [PEND_CNT_W-1:0]                               i_pend_used,
    input  logic          [ NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] i_ing_cells,
    input  logic          [ NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] i_ing_desc,
    input  logic          [NUM_QUEUES-1:0][    COUNT_W-1:0]              i_q_cells,
    input  logic          [NUM_QUEUES-1:0][    COUNT_W-1:0]              i_q_desc
);

  localparam int unsigned NUM_LANES = 4;
  localparam int unsigned NUM_COPY_LANES = 2;
  localparam int unsigned NUM_COPY_REASONS = 4;
  localparam int unsigned LANE_INC_W = $clog2(NUM_LANES + 1);
  localparam int unsigned PORT_COUNT_W = $clog2(MAX_PORTS + 1);
  localparam int unsigned COPY_INC_W = $clog2(NUM_COPY_LANES * MAX_PORTS + 1);
  localparam int unsigned REASON_INC_W = $clog2(NUM_COPY_LANES * MAX_PORTS + NUM_LANES + 1);
  localparam int unsigned COPY_SUM_W = $clog2(NUM_COPY_REASONS + 1);
  localparam int unsigned QUEUE_INC_W = $clog2(NUM_COPY_LANES * NUM_COPY_REASONS + NUM_LANES + 1);
  localparam int unsigned MARK_INC_W = 2;
  localparam int unsigned CLASS_COUNT_W = $clog2(NUM_CLASSES + 1);
  localparam int unsigned STORM_INC_W = $clog2(NUM_QUEUES + 1);
  localparam int unsigned REASON_W = $bits(tn_drop_e);
  localparam int unsigned INDEX_W = $clog2(NUM_QUEUES);
  localparam int unsigned SEL_W = $clog2(NUM_CLASSES);
  // a sweep takes at most 2 * NUM_QUEUES cycles, bus reads included
  localparam int unsigned DROP_MAX = 2 * NUM_COPY_REASONS + NUM_LANES;
  localparam int unsigned DROP_ACC_W = $clog2(DROP_MAX * 2 * NUM_QUEUES + 1);
  localparam int unsigned MARK_ACC_W = $clog2(2 * 2 * NUM_QUEUES + 1);
  localparam int unsigned PAGE_W = APB_ADDR_W - 9;
  localparam logic [MAX_PORTS-1:0] PORT_MASK = MAX_PORTS'((1 << NUM_PORTS) - 1);
  localparam tn_drop_e [NUM_COPY_REASONS-1:0] COPY_REASON = {
    DROP_WATCHDOG, DROP_FLUSH, DROP_QUEUE_DESC, DROP_QUEUE_CELLS
  };

  localparam logic [9:0] DROP_PAGE = 10'h001;
  localparam logic [13:0] PEND_WMARK_ADDR = 14'h0020;
  localparam logic [13:0] STORM_ADDR = 14'h0026;

  typedef enum logic [PAGE_W-1:0] {
    PAGE_ING_CELLS = 7'h08,
    PAGE_ING_DESC  = 7'h09,
    PAGE_Q_CELLS   = 7'h10,
    PAGE_Q_DESC    = 7'h11,
    PAGE_Q_DROP    = 7'h12,
    PAGE_Q_MARK    = 7'h13,
    PAGE_Q_WMARK   = 7'h14
  } page_e;

  function automatic logic [PORT_COUNT_W-1:0] count_ports(input logic [MAX_PORTS-1:0] bits);
    logic [7:0][1:0] pairs;
    logic [3:0][2:0] quads;
    logic [1:0][3:0] octets;
    for (int i = 0; i < 8; i++) pairs[i] = 2'(bits[2*i]) + 2'(bits[2*i+1]);
    for (int i = 0; i < 4; i++) quads[i] = 3'(pairs[2*i]) + 3'(pairs[2*i+1]);
    for (int i = 0; i < 2; i++) octets[i] = 4'(quads[2*i]) + 4'(quads[2*i+1]);
    return PORT_COUNT_W'(octets[0]) + PORT_COUNT_W'(octets[1]);
  endfunction

  function automatic logic [APB_DATA_W-1:0] saturating_add(input logic [APB_DATA_W-1:0] value,
                                                           input logic [APB_DATA_W-1:0] inc);
    logic [APB_DATA_W:0] sum;
    sum = {1'b0, value} + {1'b0, inc};
    return sum[APB_DATA_W] ? '1 : sum[APB_DATA_W-1:0];
  endfunction

  // address decode
  logic drop_hit;
  logic pend_wmark_hit;
  logic storm_hit;
  logic [REASON_W-1:0] reason;
  logic [PAGE_W-1:0] page;
  logic [PORT_W-1:0] port;
  logic [CLASS_W-1:0] class_idx;
  logic queue_page;
  logic clear;

  assign drop_hit = i_addr[15:6] == DROP_PAGE;
  assign pend_wmark_hit = i_addr[15:2] == PEND_WMARK_ADDR;
  assign storm_hit = i_addr[15:2] == STORM_ADDR;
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

  assign o_hit = drop_hit | pend_wmark_hit | storm_hit | o_read_only | queue_page;
  assign clear = i_wr_valid && (|i_wr_mask);

  // event decode, first stage
  tn_drop_evt_t [NUM_LANES-1:0] lanes;
  logic [NUM_COPY_LANES-1:0][NUM_COPY_REASONS-1:0][MAX_PORTS-1:0] copy_masks;
  logic [NUM_COPY_LANES-1:0][MAX_PORTS-1:0][COPY_SUM_W-1:0] copy_sum;
  logic [NUM_COPY_LANES-1:0][NUM_COPY_REASONS-1:0][PORT_COUNT_W-1:0] copy_count;
  logic [NUM_DROP_REASONS-1:0][LANE_INC_W-1:0] lane_inc;
  logic [NUM_DROP_REASONS-1:0][COPY_INC_W-1:0] copy_inc;
  logic [NUM_DROP_REASONS-1:0][REASON_INC_W-1:0] reason_inc_r;
  logic [NUM_DROP_REASONS-1:0][REASON_INC_W-1:0] reason_inc_nxt;
  logic [NUM_QUEUES-1:0][LANE_INC_W-1:0] queue_lane_inc;
  logic [NUM_QUEUES-1:0][QUEUE_INC_W-1:0] drop_inc_r;
  logic [NUM_QUEUES-1:0][QUEUE_INC_W-1:0] drop_inc_nxt;
  logic [NUM_QUEUES-1:0][MARK_INC_W-1:0] mark_inc_r;
  logic [NUM_QUEUES-1:0][MARK_INC_W-1:0] mark_inc_nxt;
  logic [NUM_PORTS-1:0][CLASS_COUNT_W-1:0] storm_port_r;
  logic [NUM_PORTS-1:0][CLASS_COUNT_W-1:0] storm_port_nxt;

  assign lanes = {i_disc_evt, i_drop_evt};

  always_comb begin
    for (int l = 0; l < NUM_COPY_LANES; l++) begin
      copy_masks[l] = {
        i_copy_drop[l].watchdog & PORT_MASK,
        i_copy_drop[l].flush & PORT_MASK,
        i_copy_drop[l].desc & PORT_MASK,
        i_copy_drop[l].cells & PORT_MASK
      };
      for (int k = 0; k < NUM_COPY_REASONS; k++) copy_count[l][k] = count_ports(copy_masks[l][k]);
      for (int p = 0; p < MAX_PORTS; p++) begin
        copy_sum[l][p] = COPY_SUM_W'(copy_masks[l][0][p]) + COPY_SUM_W'(copy_masks[l][1][p])
            + COPY_SUM_W'(copy_masks[l][2][p]) + COPY_SUM_W'(copy_masks[l][3][p]);
      end
    end

    for (int r = 0; r < NUM_DROP_REASONS; r++) begin
      lane_inc[r] = '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (lanes[l].valid && lanes[l].reason == tn_drop_e'(r)) begin
          lane_inc[r] = lane_inc[r] + LANE_INC_W'(1);
        end
      end
      copy_inc[r] = '0;
      for (int k = 0; k < NUM_COPY_REASONS; k++) begin
        if (COPY_REASON[k] == tn_drop_e'(r)) begin
          copy_inc[r] = COPY_INC_W'(copy_count[0][k]) + COPY_INC_W'(copy_count[1][k]);
        end
      end
      reason_inc_nxt[r] = REASON_INC_W'(lane_inc[r]) + REASON_INC_W'(copy_inc[r]);
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        queue_lane_inc[p*NUM_CLASSES+c] = '0;
        for (int l = 0; l < NUM_LANES; l++) begin
          if (lanes[l].valid && lanes[l].queue_valid && lanes[l].qid == QUEUE_W'(p * NUM_CLASSES + c)) begin
            queue_lane_inc[p*NUM_CLASSES+c] = queue_lane_inc[p*NUM_CLASSES+c] + LANE_INC_W'(1);
          end
        end
        drop_inc_nxt[p*NUM_CLASSES+c] = QUEUE_INC_W'(queue_lane_inc[p*NUM_CLASSES+c])
            + (i_copy_drop[0].tc == CLASS_W'(c) ? QUEUE_INC_W'(copy_sum[0][p]) : '0)
            + (i_copy_drop[1].tc == CLASS_W'(c) ? QUEUE_INC_W'(copy_sum[1][p]) : '0);

        mark_inc_nxt[p*NUM_CLASSES+c] = '0;
        for (int l = 0; l < 2; l++) begin
          if (i_mark_evt[l].ports[p] && i_mark_evt[l].tc == CLASS_W'(c)) begin
            mark_inc_nxt[p*NUM_CLASSES+c] = mark_inc_nxt[p*NUM_CLASSES+c] + MARK_INC_W'(1);
          end
        end
      end

      storm_port_nxt[p] = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        storm_port_nxt[p] = storm_port_nxt[p] + CLASS_COUNT_W'(i_wd_storm_evt[p*NUM_CLASSES+c]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reason_inc_r <= '0;
      drop_inc_r   <= '0;
      mark_inc_r   <= '0;
      storm_port_r <= '0;
    end else begin
      reason_inc_r <= reason_inc_nxt;
      drop_inc_r   <= drop_inc_nxt;
      mark_inc_r   <= mark_inc_nxt;
      storm_port_r <= storm_port_nxt;
    end
  end

  // storm events of every port, summed as a tree
  logic [MAX_PORTS-1:0][CLASS_COUNT_W-1:0] storm_leaf;
  logic [7:0][CLASS_COUNT_W:0] storm_l1;
  logic [3:0][CLASS_COUNT_W+1:0] storm_l2;
  logic [1:0][CLASS_COUNT_W+2:0] storm_l3;
  logic [STORM_INC_W-1:0] storm_inc;

  always_comb begin
    storm_leaf = '0;
    for (int p = 0; p < NUM_PORTS; p++) storm_leaf[p] = storm_port_r[p];
    for (int i = 0; i < 8; i++) begin
      storm_l1[i] = (CLASS_COUNT_W + 1)'(storm_leaf[2*i]) + (CLASS_COUNT_W + 1)'(storm_leaf[2*i+1]);
    end
    for (int i = 0; i < 4; i++) begin
      storm_l2[i] = (CLASS_COUNT_W + 2)'(storm_l1[2*i]) + (CLASS_COUNT_W + 2)'(storm_l1[2*i+1]);
    end
    for (int i = 0; i < 2; i++) begin
      storm_l3[i] = (CLASS_COUNT_W + 3)'(storm_l2[2*i]) + (CLASS_COUNT_W + 3)'(storm_l2[2*i+1]);
    end
    storm_inc = STORM_INC_W'(storm_l3[0]) + STORM_INC_W'(storm_l3[1]);
  end

  // clears, indexed by port * 8 + class in every build
  logic [NUM_DROP_REASONS-1:0] reason_clear;
  logic [NUM_QUEUES-1:0] drop_clear;
  logic [NUM_QUEUES-1:0] mark_clear;
  logic [NUM_QUEUES-1:0] wmark_clear;
  logic [NUM_QUEUES-1:0] queue_sel;
  logic storm_clear;
  logic pend_wmark_clear;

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
    storm_clear = clear && storm_hit;
    pend_wmark_clear = clear && pend_wmark_hit;
  end

  // counters, second stage
  // An event and a clear in one cycle leave the event counted, so no event is lost.
  // The clear selects after the adder to keep the address decode off the carry chain.
  logic [NUM_DROP_REASONS-1:0][APB_DATA_W-1:0] reason_count_r;
  logic [NUM_DROP_REASONS-1:0][APB_DATA_W-1:0] reason_count_nxt;
  logic [APB_DATA_W-1:0] storm_count_r;
  logic [APB_DATA_W-1:0] storm_count_nxt;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] wmark_r;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] wmark_nxt;
  logic [PEND_CNT_W-1:0] pend_wmark_r;
  logic [PEND_CNT_W-1:0] pend_wmark_nxt;

  always_comb begin
    for (int r = 0; r < NUM_DROP_REASONS; r++) begin
      reason_count_nxt[r] = reason_clear[r] ? APB_DATA_W'(reason_inc_r[r]) :
          saturating_add(reason_count_r[r], APB_DATA_W'(reason_inc_r[r]));
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (wmark_clear[q] || i_q_cells[q] > wmark_r[q]) wmark_nxt[q] = i_q_cells[q];
      else wmark_nxt[q] = wmark_r[q];
    end
    storm_count_nxt = storm_clear ? APB_DATA_W'(storm_inc) :
        saturating_add(storm_count_r, APB_DATA_W'(storm_inc));
    if (pend_wmark_clear || i_pend_used > pend_wmark_r) pend_wmark_nxt = i_pend_used;
    else pend_wmark_nxt = pend_wmark_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reason_count_r <= '0;
      storm_count_r  <= '0;
      wmark_r        <= '0;
      pend_wmark_r   <= '0;
    end else begin
      reason_count_r <= reason_count_nxt;
      storm_count_r  <= storm_count_nxt;
      wmark_r        <= wmark_nxt;
      pend_wmark_r   <= pend_wmark_nxt;
    end
  end

  // queue counters
  // The 32-bit drop and mark counts of every queue are held in one RAM entry,
  // and events collect in a narrow count per queue until a sweep, one queue per
  // cycle, adds them to the entry. A bus read of a queue counter takes the
  // sweep's read port for one cycle and adds the waiting count to the entry.
  // A clear zeroes the waiting count and marks the entry as zero until the
  // next visit writes it.
  logic [NUM_QUEUES-1:0][DROP_ACC_W-1:0] drop_wait_r;
  logic [NUM_QUEUES-1:0][DROP_ACC_W-1:0] drop_wait_nxt;
  logic [NUM_QUEUES-1:0][MARK_ACC_W-1:0] mark_wait_r;
  logic [NUM_QUEUES-1:0][MARK_ACC_W-1:0] mark_wait_nxt;
  logic [NUM_QUEUES-1:0] drop_zero_r;
  logic [NUM_QUEUES-1:0] drop_zero_nxt;
  logic [NUM_QUEUES-1:0] mark_zero_r;
  logic [NUM_QUEUES-1:0] mark_zero_nxt;
  logic [NUM_QUEUES-1:0] drop_top_r;
  logic [NUM_QUEUES-1:0] drop_top_nxt;
  logic [NUM_QUEUES-1:0] mark_top_r;
  logic [NUM_QUEUES-1:0] mark_top_nxt;

  logic [INDEX_W-1:0] sweep_r;
  logic [INDEX_W-1:0] visit_r;
  logic visit_valid_r;
  logic [NUM_QUEUES-1:0] visit_hit;
  logic bus_queue_valid;
  logic [INDEX_W-1:0] bus_queue;
  logic bus_read;
  logic bus_forward;
  logic ram_re;
  logic [INDEX_W-1:0] ram_raddr;
  logic [2*APB_DATA_W-1:0] ram_rdata;
  logic [2*APB_DATA_W-1:0] ram_wdata;
  logic [APB_DATA_W-1:0] visit_drop;
  logic [APB_DATA_W-1:0] visit_mark;

  assign bus_queue_valid = 32'(port) < NUM_PORTS && 32'(class_idx) < NUM_CLASSES;
  assign bus_queue = INDEX_W'({port, class_idx[SEL_W-1:0]});
  assign bus_read = i_rd_start && bus_queue_valid && (page == PAGE_Q_DROP || page == PAGE_Q_MARK);
  // the entry being written is taken from the write data instead of the RAM
  assign bus_forward = bus_read && visit_valid_r && visit_r == bus_queue;
  assign ram_re = !bus_forward;
  assign ram_raddr = bus_read ? bus_queue : sweep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r       <= '0;
      visit_r       <= '0;
      visit_valid_r <= 1'b0;
    end else begin
      visit_valid_r <= !bus_read;
      if (!bus_read) begin
        sweep_r <= (sweep_r == INDEX_W'(NUM_QUEUES - 1)) ? '0 : sweep_r + 1'b1;
        visit_r <= sweep_r;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) visit_hit[q] = visit_valid_r && visit_r == INDEX_W'(q);
  end

  tn_ram_1r1w #(
      .WIDTH (2 * APB_DATA_W),
      .DEPTH (NUM_QUEUES),
      .MASK_W(1)
  ) u_count (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata),
      .i_we   (visit_valid_r),
      .i_waddr(visit_r),
      .i_wmask(1'b1),
      .i_wdata(ram_wdata)
  );

  assign visit_drop = drop_zero_r[visit_r] ? APB_DATA_W'(drop_wait_r[visit_r]) : saturating_add(
      ram_rdata[APB_DATA_W-1:0], APB_DATA_W'(drop_wait_r[visit_r])
  );
  assign visit_mark = mark_zero_r[visit_r] ? APB_DATA_W'(mark_wait_r[visit_r]) : saturating_add(
      ram_rdata[2*APB_DATA_W-1:APB_DATA_W], APB_DATA_W'(mark_wait_r[visit_r])
  );
  assign ram_wdata = {visit_mark, visit_drop};

  // an event and a clear in one cycle leave the event counted
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      drop_wait_nxt[q] = (drop_clear[q] || visit_hit[q]) ? DROP_ACC_W'(drop_inc_r[q]) :
          drop_wait_r[q] + DROP_ACC_W'(drop_inc_r[q]);
      mark_wait_nxt[q] = (mark_clear[q] || visit_hit[q]) ? MARK_ACC_W'(mark_inc_r[q]) :
          mark_wait_r[q] + MARK_ACC_W'(mark_inc_r[q]);
      drop_zero_nxt[q] = drop_clear[q] || (drop_zero_r[q] && !visit_hit[q]);
      mark_zero_nxt[q] = mark_clear[q] || (mark_zero_r[q] && !visit_hit[q]);
      drop_top_nxt[q] = !drop_clear[q] && (drop_top_r[q] || (visit_hit[q] && &visit_drop));
      mark_top_nxt[q] = !mark_clear[q] && (mark_top_r[q] || (visit_hit[q] && &visit_mark));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_wait_r <= '0;
      mark_wait_r <= '0;
      drop_zero_r <= '1;
      mark_zero_r <= '1;
      drop_top_r  <= '0;
      mark_top_r  <= '0;
    end else begin
      drop_wait_r <= drop_wait_nxt;
      mark_wait_r <= mark_wait_nxt;
      drop_zero_r <= drop_zero_nxt;
      mark_zero_r <= mark_zero_nxt;
      drop_top_r  <= drop_top_nxt;
      mark_top_r  <= mark_top_nxt;
    end
  end

  // bus read of a queue counter, completed in the cycle after the RAM read
  logic bus_read_r;
  logic bus_forward_r;
  logic bus_mark_r;
  logic bus_zero_r;
  logic [DROP_ACC_W-1:0] bus_wait_r;
  logic [APB_DATA_W-1:0] bus_forward_data_r;
  logic [APB_DATA_W-1:0] bus_stored;
  logic [APB_DATA_W-1:0] bus_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bus_read_r <= 1'b0;
    else bus_read_r <= bus_read;
  end

  always_ff @(posedge i_clk) begin
    if (bus_read) begin
      bus_forward_r <= bus_forward;
      bus_mark_r    <= page == PAGE_Q_MARK;
      if (page == PAGE_Q_MARK) begin
        bus_zero_r <= mark_zero_r[bus_queue];
        bus_wait_r <= DROP_ACC_W'(mark_wait_r[bus_queue]);
        bus_forward_data_r <= visit_mark;
      end else begin
        bus_zero_r <= drop_zero_r[bus_queue];
        bus_wait_r <= drop_wait_r[bus_queue];
        bus_forward_data_r <= visit_drop;
      end
    end
  end

  always_comb begin
    if (bus_forward_r) bus_stored = bus_forward_data_r;
    else if (bus_zero_r) bus_stored = '0;
    else if (bus_mark_r) bus_stored = ram_rdata[2*APB_DATA_W-1:APB_DATA_W];
    else bus_stored = ram_rdata[APB_DATA_W-1:0];
  end

  // a forwarded entry already holds its waiting count
  assign bus_count = bus_forward_r ? bus_stored : saturating_add(
      bus_stored, APB_DATA_W'(bus_wait_r)
  );

  // saturation flag, one cycle after a counter reaches its top
  logic saturated_r;
  logic saturated_nxt;

  always_comb begin
    saturated_nxt = (&storm_count_r) || (|drop_top_r) || (|mark_top_r);
    for (int r = 0; r < NUM_DROP_REASONS; r++) saturated_nxt |= &reason_count_r[r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) saturated_r <= 1'b0;
    else saturated_r <= saturated_nxt;
  end

  assign o_saturated = saturated_r;

  // read, first mux stage, an and-or over one-hot selects
  logic [APB_DATA_W-1:0] rd_data_r;
  logic [APB_DATA_W-1:0] rd_data_nxt;

  always_comb begin
    rd_data_nxt = '0;
    for (int r = 0; r < NUM_DROP_REASONS; r++) begin
      rd_data_nxt |= {APB_DATA_W{drop_hit && reason == REASON_W'(r)}} & reason_count_r[r];
    end
    rd_data_nxt |= {APB_DATA_W{storm_hit}} & storm_count_r;
    rd_data_nxt |= {APB_DATA_W{pend_wmark_hit}} & 32'(pend_wmark_r);

    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        rd_data_nxt |= {APB_DATA_W{queue_sel[p*NUM_CLASSES+c] && page == PAGE_ING_CELLS}}
            & 32'(i_ing_cells[p][c]);
        rd_data_nxt |= {APB_DATA_W{queue_sel[p*NUM_CLASSES+c] && page == PAGE_ING_DESC}}
            & 32'(i_ing_desc[p][c]);
        rd_data_nxt |= {APB_DATA_W{queue_sel[p*NUM_CLASSES+c] && page == PAGE_Q_CELLS}}
            & 32'(i_q_cells[p*NUM_CLASSES+c]);
        rd_data_nxt |= {APB_DATA_W{queue_sel[p*NUM_CLASSES+c] && page == PAGE_Q_DESC}}
            & 32'(i_q_desc[p*NUM_CLASSES+c]);
        rd_data_nxt |= {APB_DATA_W{queue_sel[p*NUM_CLASSES+c] && page == PAGE_Q_WMARK}}
            & 32'(wmark_r[p*NUM_CLASSES+c]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rd_data_r <= rd_data_nxt;
  end

  assign o_rd_data = rd_data_r | ({APB_DATA_W{bus_read_r}} & bus_count);

  // event lanes
  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(lanes[l].valid && lanes[l].queue_valid) || 32'(lanes[l].qid) < NUM_QUEUES);
  end
  for (genvar l = 0; l < 2; l++) begin : gen_mark_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_mark_evt[l].ports & ~PORT_MASK) == '0);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((i_copy_drop[l].cells | i_copy_drop[l].desc | i_copy_drop[l].flush
          | i_copy_drop[l].watchdog) & ~PORT_MASK) == '0);
  end

  // queue counters
  a_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(ram_re && visit_valid_r && ram_raddr == visit_r));
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : gen_wait_checks
    a_drop_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop_clear[q] || visit_hit[q]
      || (DROP_ACC_W + 1)'(drop_wait_r[q]) + (DROP_ACC_W + 1)'(drop_inc_r[q]) < (1 << DROP_ACC_W));
    a_mark_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mark_clear[q] || visit_hit[q]
      || (MARK_ACC_W + 1)'(mark_wait_r[q]) + (MARK_ACC_W + 1)'(mark_inc_r[q]) < (1 << MARK_ACC_W));
  end

  // watermarks bound their counts
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : gen_queue_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> wmark_r[q] >= $past(
        i_q_cells[q]
    ));
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> pend_wmark_r >= $past(
      i_pend_used
  ));

endmodule
