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
    output logic    [   COUNT_W-1:0]                               o_free_desc
);

  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned DESC_CAP = NUM_CELLS - NUM_QUEUES;
  localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS);
  localparam int unsigned CLASS_IDX_W = $clog2(NUM_CLASSES);
  localparam int unsigned QUEUE_IDX_W = $clog2(NUM_QUEUES);
  localparam int unsigned COPY_CNT_W = $clog2(NUM_PORTS + 1);
  localparam int unsigned FREE_W = COUNT_W + 2;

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
  logic count_wrap;

  // admissions, then dequeues
  always_comb begin
    logic [ PORT_IDX_W-1:0] port;
    logic [CLASS_IDX_W-1:0] group;
    logic [QUEUE_IDX_W-1:0] queue;
    logic [ COPY_CNT_W-1:0] copies;

    dpg_nxt    = dpg_r;
    qcells_nxt = qcells_r;
    qdesc_nxt  = qdesc_r;
    dused_nxt  = dused_r;
    count_wrap = 1'b0;
    queue      = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      port   = i_port[k][PORT_IDX_W-1:0];
      group  = i_pg[k][CLASS_IDX_W-1:0];
      copies = COPY_CNT_W'($countones(i_copies[k]));
      if (i_admit[k]) begin
        count_wrap |= (COUNT_W + 1)'(dpg_nxt[port][group]) + (COUNT_W + 1)'(copies)
            > (COUNT_W + 1)'({COUNT_W{1'b1}});
        count_wrap |= (COUNT_W + 1)'(dused_nxt) + (COUNT_W + 1)'(copies)
            > (COUNT_W + 1)'({COUNT_W{1'b1}});
        dpg_nxt[port][group] += COUNT_W'(copies);
        dused_nxt += COUNT_W'(copies);
        for (int e = 0; e < NUM_PORTS; e++) begin
          queue = QUEUE_IDX_W'({PORT_IDX_W'(e), i_tc[k][CLASS_IDX_W-1:0]});
          if (i_copies[k][e]) begin
            count_wrap |= qdesc_nxt[queue] == '1;
            count_wrap |= {1'b0, qcells_nxt[queue]} + (COUNT_W + 1)'(i_cells[k])
                > (COUNT_W + 1)'({COUNT_W{1'b1}});
            qcells_nxt[queue] += COUNT_W'(i_cells[k]);
            qdesc_nxt[queue] += 1'b1;
          end
        end
      end
    end
    for (int k = 0; k < NUM_LANES; k++) begin
      port  = i_deq[k].desc.port[PORT_IDX_W-1:0];
      group = i_deq[k].desc.pg[CLASS_IDX_W-1:0];
      queue = i_deq[k].qid[QUEUE_IDX_W-1:0];
      if (i_deq[k].valid) begin
        count_wrap |= dpg_nxt[port][group] == '0 || qdesc_nxt[queue] == '0 || dused_nxt == '0;
        count_wrap |= qcells_nxt[queue] < COUNT_W'(i_deq[k].desc.cells);
        dpg_nxt[port][group] -= 1'b1;
        qcells_nxt[queue] -= COUNT_W'(i_deq[k].desc.cells);
        qdesc_nxt[queue] -= 1'b1;
        dused_nxt -= 1'b1;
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

  a_queue_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !count_wrap);
endmodule
