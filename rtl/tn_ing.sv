module tn_ing
  import tn_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = 16,
    parameter int unsigned NUM_CLASSES = 8
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_init_done,
    input  logic        [NUM_PORTS-1:0]                  i_rx_tvalid,
    output logic        [NUM_PORTS-1:0]                  o_rx_tready,
    input  logic        [NUM_PORTS-1:0][     DATA_W-1:0] i_rx_tdata,
    input  logic        [NUM_PORTS-1:0][     KEEP_W-1:0] i_rx_tkeep,
    input  logic        [NUM_PORTS-1:0]                  i_rx_tlast,
    input  logic        [NUM_PORTS-1:0]                  i_rx_tuser,
    input  logic        [NUM_PORTS-1:0]                  i_meta_valid,
    output logic        [NUM_PORTS-1:0]                  o_meta_ready,
    input  tn_meta_t    [NUM_PORTS-1:0]                  i_meta,
    output logic        [          1:0][  NUM_PORTS-1:0] o_arb_req,
    output logic        [NUM_PORTS-1:0]                  o_arb_cell,
    output logic        [NUM_PORTS-1:0]                  o_arb_last,
    input  logic        [          1:0][  NUM_PORTS-1:0] i_gnt,
    output logic        [NUM_PORTS-1:0]                  o_gnt_cell,
    input  logic        [          1:0][     CELL_W-1:0] i_alloc_cell,
    input  logic                                         i_pkt_ready,
    input  logic        [NUM_PORTS-1:0][NUM_CLASSES-1:0] i_doom,
    output tn_cell_wr_t [          1:0]                  o_wr,
    output logic        [          1:0][CELL_DATA_W-1:0] o_wr_data,
    output tn_charge_t  [          1:0]                  o_charge,
    output tn_pkt_t     [          1:0]                  o_pkt
);

  logic        [NUM_PORTS-1:0]                  port_req;
  logic        [NUM_PORTS-1:0][            1:0] port_gnt;
  tn_cell_wr_t [NUM_PORTS-1:0]                  port_wr;
  logic        [NUM_PORTS-1:0][CELL_DATA_W-1:0] port_wr_data;
  tn_charge_t  [NUM_PORTS-1:0]                  port_charge;
  tn_pkt_t     [NUM_PORTS-1:0]                  port_pkt;

  tn_cell_wr_t [          1:0]                  wr_r;
  tn_cell_wr_t [          1:0]                  wr_nxt;
  logic        [          1:0][CELL_DATA_W-1:0] wr_data_r;
  logic        [          1:0][CELL_DATA_W-1:0] wr_data_nxt;
  tn_charge_t  [          1:0]                  charge_r;
  tn_charge_t  [          1:0]                  charge_nxt;
  tn_pkt_t     [          1:0]                  pkt_r;
  tn_pkt_t     [          1:0]                  pkt_nxt;
  logic                                         ready_last_r;
  logic        [          1:0]                  pkt_held;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_gnt[p] = {i_gnt[1][p], i_gnt[0][p]};

    tn_ing_port #(
        .NUM_CLASSES(NUM_CLASSES)
    ) u_port (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_port      (PORT_W'(p)),
        .i_init_done (i_init_done),
        .i_rx_tvalid (i_rx_tvalid[p]),
        .o_rx_tready (o_rx_tready[p]),
        .i_rx_tdata  (i_rx_tdata[p]),
        .i_rx_tkeep  (i_rx_tkeep[p]),
        .i_rx_tlast  (i_rx_tlast[p]),
        .i_rx_tuser  (i_rx_tuser[p]),
        .i_meta_valid(i_meta_valid[p]),
        .o_meta_ready(o_meta_ready[p]),
        .i_meta      (i_meta[p]),
        .o_req       (port_req[p]),
        .o_req_cell  (o_arb_cell[p]),
        .o_req_last  (o_arb_last[p]),
        .i_gnt       (port_gnt[p]),
        .o_gnt_cell  (o_gnt_cell[p]),
        .i_alloc_cell(i_alloc_cell),
        .i_doom      (i_doom[p]),
        .o_wr        (port_wr[p]),
        .o_wr_data   (port_wr_data[p]),
        .o_charge    (port_charge[p]),
        .o_pkt       (port_pkt[p])
    );
  end

  // both columns carry every request, and tn_arb qualifies them per column
  assign o_arb_req = {2{port_req}};

  // grant muxes, and-or over the one-hot grant of each column
  always_comb begin
    wr_nxt      = '0;
    wr_data_nxt = '0;
    charge_nxt  = '0;
    pkt_nxt     = '0;
    for (int g = 0; g < 2; g++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_gnt[g][p]) begin
          wr_nxt[g]      = wr_nxt[g] | port_wr[p];
          wr_data_nxt[g] = wr_data_nxt[g] | port_wr_data[p];
          charge_nxt[g]  = charge_nxt[g] | port_charge[p];
          pkt_nxt[g]     = pkt_nxt[g] | port_pkt[p];
        end
      end
    end
  end

  // descriptors held while the packet handshake is low
  // tn_arb grants a packet end only while i_pkt_ready is set, and the end is
  // popped a cycle later, so a descriptor can meet a low i_pkt_ready. It waits
  // in its lane register, which is free again before the next packet end.
  always_comb begin
    for (int g = 0; g < 2; g++) pkt_held[g] = pkt_r[g].valid && !ready_last_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r         <= '0;
      charge_r     <= '0;
      pkt_r        <= '0;
      ready_last_r <= 1'b0;
    end else begin
      wr_r         <= wr_nxt;
      charge_r     <= charge_nxt;
      ready_last_r <= i_pkt_ready;
      for (int g = 0; g < 2; g++) begin
        if (pkt_nxt[g].valid || !pkt_held[g]) pkt_r[g] <= pkt_nxt[g];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < 2; g++) begin
      if (wr_nxt[g].valid) wr_data_r[g] <= wr_data_nxt[g];
    end
  end

  assign o_wr      = wr_r;
  assign o_wr_data = wr_data_r;
  assign o_charge  = charge_r;
  always_comb begin
    o_pkt = pkt_r;
    for (int g = 0; g < 2; g++) o_pkt[g].valid = pkt_r[g].valid && ready_last_r;
  end

  // assertions
  for (genvar g = 0; g < 2; g++) begin : g_column_checks
    grant_one_hot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_gnt[g] & (i_gnt[g] - 1'b1)) == '0);

    held_packet_not_overwritten :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pkt_nxt[g].valid && pkt_held[g]));

    charge_with_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_charge[g].valid == o_wr[g].valid);
  end

  write_lanes_distinct_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_wr[0].valid && o_wr[1].valid) || o_wr[0].addr != o_wr[1].addr);

endmodule
