module tn_adm_queue
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CELLS   = 32768,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    input  logic    [           1:0]                               i_admit,
    input  logic    [           1:0][  NUM_PORTS-1:0]              i_copies,
    input  logic    [           1:0][    CLASS_W-1:0]              i_tc,
    input  logic    [           1:0][    NCELL_W-1:0]              i_cells,
    input  logic    [           1:0][     PORT_W-1:0]              i_port,
    input  logic    [           1:0][    CLASS_W-1:0]              i_pg,
    input  tn_enq_t [           1:0]                               i_deq,
    output logic    [ NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] o_ing_desc,
    output logic    [NUM_QUEUES-1:0][    COUNT_W-1:0]              o_q_cells,
    output logic    [NUM_QUEUES-1:0][    COUNT_W-1:0]              o_q_desc,
    output logic    [   COUNT_W-1:0]                               o_desc_used,
    output logic    [   COUNT_W-1:0]                               o_free_desc,
    output logic                                                   o_wrap
);

  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned DESC_CAP = NUM_CELLS - NUM_QUEUES;
  localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS);
  localparam int unsigned CLASS_IDX_W = $clog2(NUM_CLASSES);
  localparam int unsigned QUEUE_IDX_W = $clog2(NUM_QUEUES);
  localparam int unsigned COPY_CNT_W = $clog2(NUM_PORTS + 1);
  localparam int unsigned FREE_W = COUNT_W + 2;

  localparam int unsigned SUM_W = COUNT_W + NCELL_W + 3;

  typedef logic signed [SUM_W-1:0] sum_t;

  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] dpg_r;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] dpg_nxt;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] qcells_r;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] qcells_nxt;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] qdesc_r;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] qdesc_nxt;
  logic [COUNT_W-1:0] dused_r;
  logic [COUNT_W-1:0] dused_nxt;
  logic [COUNT_W-1:0] free_desc_r;
  logic [COUNT_W-1:0] free_desc_nxt;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] dpg_wrap;
  logic [NUM_QUEUES-1:0] qcells_wrap;
  logic [NUM_QUEUES-1:0] qdesc_wrap;
  logic dused_wrap;

  // Admissions are added before dequeues are taken away, so the top is checked on the sum of
  // the admissions alone. A count that would leave [0, max] is held at the bound it passed.
  function automatic logic [COUNT_W:0] update(input logic [COUNT_W-1:0] count, input sum_t up,
                                              input sum_t down);
    sum_t raised;
    sum_t sum;
    logic wrap;
    raised = sum_t'(count) + up;
    sum = raised - down;
    wrap = sum < 0 || raised > sum_t'({COUNT_W{1'b1}});
    if (sum < 0) return {wrap, COUNT_W'(0)};
    if (sum > sum_t'({COUNT_W{1'b1}})) return {wrap, {COUNT_W{1'b1}}};
    return {wrap, sum[COUNT_W-1:0]};
  endfunction

  always_comb begin
    logic [NUM_LANES-1:0][COPY_CNT_W-1:0] copies;
    sum_t used_up;
    sum_t used_down;

    used_up   = '0;
    used_down = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      copies[k] = COPY_CNT_W'($countones(i_copies[k]));
      if (i_admit[k]) used_up += sum_t'(copies[k]);
      if (i_deq[k].valid) used_down += sum_t'(1);
    end
    {dused_wrap, dused_nxt} = update(dused_r, used_up, used_down);

    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [QUEUE_IDX_W-1:0] queue;
        sum_t group_up;
        sum_t group_down;
        sum_t cells_up;
        sum_t cells_down;
        sum_t desc_up;
        sum_t desc_down;
        queue = QUEUE_IDX_W'({PORT_IDX_W'(p), CLASS_IDX_W'(c)});
        group_up = '0;
        group_down = '0;
        cells_up = '0;
        cells_down = '0;
        desc_up = '0;
        desc_down = '0;
        for (int k = 0; k < NUM_LANES; k++) begin
          if (i_admit[k] && i_port[k][PORT_IDX_W-1:0] == PORT_IDX_W'(p)
              && i_pg[k][CLASS_IDX_W-1:0] == CLASS_IDX_W'(c)) begin
            group_up += sum_t'(copies[k]);
          end
          if (i_deq[k].valid && i_deq[k].desc.port[PORT_IDX_W-1:0] == PORT_IDX_W'(p)
              && i_deq[k].desc.pg[CLASS_IDX_W-1:0] == CLASS_IDX_W'(c)) begin
            group_down += sum_t'(1);
          end

          // queue (p, c) as an egress queue
          if (i_admit[k] && i_copies[k][p] && i_tc[k][CLASS_IDX_W-1:0] == CLASS_IDX_W'(c)) begin
            cells_up += sum_t'(i_cells[k]);
            desc_up += sum_t'(1);
          end
          if (i_deq[k].valid && i_deq[k].qid[QUEUE_IDX_W-1:0] == queue) begin
            cells_down += sum_t'(i_deq[k].desc.cells);
            desc_down += sum_t'(1);
          end
        end
        {dpg_wrap[p][c], dpg_nxt[p][c]} = update(dpg_r[p][c], group_up, group_down);
        {qcells_wrap[queue], qcells_nxt[queue]} = update(qcells_r[queue], cells_up, cells_down);
        {qdesc_wrap[queue], qdesc_nxt[queue]} = update(qdesc_r[queue], desc_up, desc_down);
      end
    end
  end

  // free descriptor count less the margin
  always_comb begin
    logic signed [FREE_W-1:0] desc_left;
    desc_left = $signed(FREE_W'(DESC_CAP)) - $signed(FREE_W'(dused_r)) -
        $signed(FREE_W'(FREE_MARGIN));
    free_desc_nxt = desc_left < 0 ? '0 : COUNT_W'(desc_left);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dpg_r       <= '0;
      qcells_r    <= '0;
      qdesc_r     <= '0;
      dused_r     <= '0;
      free_desc_r <= '0;
    end else begin
      dpg_r       <= dpg_nxt;
      qcells_r    <= qcells_nxt;
      qdesc_r     <= qdesc_nxt;
      dused_r     <= dused_nxt;
      free_desc_r <= free_desc_nxt;
    end
  end

  assign o_ing_desc  = dpg_r;
  assign o_q_cells   = qcells_r;
  assign o_q_desc    = qdesc_r;
  assign o_desc_used = dused_r;
  assign o_free_desc = free_desc_r;
  assign o_wrap = dused_wrap || dpg_wrap != '0 || qcells_wrap != '0 || qdesc_wrap != '0;
endmodule
