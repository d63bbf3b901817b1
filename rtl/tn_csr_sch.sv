module tn_csr_sch
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // the byte lane bits of a word address are ignored
    input  logic        [APB_ADDR_W-1:0] i_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         o_hit,
    input  logic                         i_wr_valid,
    input  logic        [APB_DATA_W-1:0] i_wr_data,
    input  logic        [APB_DATA_W-1:0] i_wr_mask,
    input  logic                         i_commit,
    output logic        [APB_DATA_W-1:0] o_rd_data,
    output tn_sch_cfg_t [NUM_QUEUES-1:0] o_sch_cfg
);

  localparam int unsigned QUANTUM_RESET = 1536;

  localparam logic [5:0] SCH_PAGE = 6'h01;
  localparam logic [4:0] SHP_PAGE = 5'h06;

  typedef enum logic [1:0] {
    SHP_MIN_RATE  = 2'd0,
    SHP_MIN_BURST = 2'd1,
    SHP_MAX_RATE  = 2'd2,
    SHP_MAX_BURST = 2'd3
  } shp_field_e;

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

  // address decode, entries are port * 8 + class in every build
  logic sch_hit;
  logic shp_hit;
  logic [PORT_W-1:0] sch_port;
  logic [CLASS_W-1:0] sch_class;
  logic sch_field;
  logic [PORT_W-1:0] shp_port;
  logic [CLASS_W-1:0] shp_class;
  shp_field_e shp_field;
  logic [NUM_QUEUES-1:0] sch_sel;
  logic [NUM_QUEUES-1:0] shp_sel;

  assign sch_hit = i_addr[15:10] == SCH_PAGE;
  assign shp_hit = i_addr[15:11] == SHP_PAGE;
  assign sch_port = i_addr[9:6];
  assign sch_class = i_addr[5:3];
  assign sch_field = i_addr[2];
  assign shp_port = i_addr[10:7];
  assign shp_class = i_addr[6:4];
  assign shp_field = shp_field_e'(i_addr[3:2]);
  assign o_hit = sch_hit | shp_hit;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        sch_sel[p*NUM_CLASSES+c] = sch_hit && sch_port == PORT_W'(p) && sch_class == CLASS_W'(c);
        shp_sel[p*NUM_CLASSES+c] = shp_hit && shp_port == PORT_W'(p) && shp_class == CLASS_W'(c);
      end
    end
  end

  // shadow writes
  // The write mask is merged once, into the addressed field as the read mux
  // returns it, so every entry only loads the merged word.
  tn_sch_cfg_t [NUM_QUEUES-1:0] shadow_r;
  tn_sch_cfg_t [NUM_QUEUES-1:0] shadow_nxt;
  logic [APB_DATA_W-1:0] rd_data_nxt;
  logic [BURST_W-1:0] wr_word;

  // no field is wider than a burst
  assign wr_word = BURST_W'(merge(rd_data_nxt, i_wr_data, i_wr_mask));

  always_comb begin
    shadow_nxt = shadow_r;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (i_wr_valid && sch_sel[q]) begin
        if (sch_field) shadow_nxt[q].group = CLASS_W'(wr_word);
        else shadow_nxt[q].quantum = QUANTUM_W'(wr_word);
      end
      if (i_wr_valid && shp_sel[q]) begin
        unique case (shp_field)
          SHP_MIN_RATE: shadow_nxt[q].min_shaper.rate = RATE_W'(wr_word);
          SHP_MIN_BURST: shadow_nxt[q].min_shaper.burst = BURST_W'(wr_word);
          SHP_MAX_RATE: shadow_nxt[q].max_shaper.rate = RATE_W'(wr_word);
          SHP_MAX_BURST: shadow_nxt[q].max_shaper.burst = BURST_W'(wr_word);
          default: ;
        endcase
      end
    end
  end

  // active copy
  tn_sch_cfg_t [NUM_QUEUES-1:0] active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= {NUM_QUEUES{SCH_RESET}};
      active_r <= {NUM_QUEUES{SCH_RESET}};
    end else begin
      shadow_r <= shadow_nxt;
      if (i_commit) active_r <= shadow_r;
    end
  end

  assign o_sch_cfg = active_r;

  // shadow read, first mux stage, an and-or over one-hot selects
  logic [APB_DATA_W-1:0] rd_data_r;

  always_comb begin
    rd_data_nxt = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      rd_data_nxt |= {APB_DATA_W{sch_sel[q] && !sch_field}} & 32'(shadow_r[q].quantum);
      rd_data_nxt |= {APB_DATA_W{sch_sel[q] && sch_field}} & 32'(shadow_r[q].group);
      rd_data_nxt |= {APB_DATA_W{shp_sel[q] && shp_field == SHP_MIN_RATE}}
          & 32'(shadow_r[q].min_shaper.rate);
      rd_data_nxt |= {APB_DATA_W{shp_sel[q] && shp_field == SHP_MIN_BURST}}
          & 32'(shadow_r[q].min_shaper.burst);
      rd_data_nxt |= {APB_DATA_W{shp_sel[q] && shp_field == SHP_MAX_RATE}}
          & 32'(shadow_r[q].max_shaper.rate);
      rd_data_nxt |= {APB_DATA_W{shp_sel[q] && shp_field == SHP_MAX_BURST}}
          & 32'(shadow_r[q].max_shaper.burst);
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({sch_hit, shp_hit}));

endmodule
