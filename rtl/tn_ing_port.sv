module tn_ing_port
  import tn_pkg::*;
#(
    parameter int unsigned NUM_CLASSES = 8
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic        [     PORT_W-1:0]             i_port,
    input  logic                                      i_init_done,
    input  logic                                      i_rx_tvalid,
    output logic                                      o_rx_tready,
    input  logic        [     DATA_W-1:0]             i_rx_tdata,
    input  logic        [     KEEP_W-1:0]             i_rx_tkeep,
    input  logic                                      i_rx_tlast,
    input  logic                                      i_rx_tuser,
    input  logic                                      i_meta_valid,
    output logic                                      o_meta_ready,
    input  tn_meta_t                                  i_meta,
    output logic                                      o_req,
    output logic                                      o_req_cell,
    output logic                                      o_req_last,
    input  logic        [            1:0]             i_gnt,
    output logic                                      o_gnt_cell,
    input  logic        [            1:0][CELL_W-1:0] i_alloc_cell,
    input  logic        [NUM_CLASSES-1:0]             i_doom,
    output tn_cell_wr_t                               o_wr,
    output logic        [CELL_DATA_W-1:0]             o_wr_data,
    output tn_charge_t                                o_charge,
    output tn_pkt_t                                   o_pkt
);

  localparam int unsigned SLOTS = 3;
  localparam int unsigned SLOT_IDX_W = 2;
  localparam int unsigned BEAT_IDX_W = $clog2(BEATS_PER_CELL);
  localparam int unsigned KEEP_CNT_W = $clog2(KEEP_W + 1);
  localparam int unsigned PKT_ID_W = 2;
  localparam int unsigned CELL_SHIFT = $clog2(CELL_BYTES);

  typedef struct packed {
    logic                last;
    logic                marker;
    logic [BYTES_W-1:0]  bytes;
    tn_drop_e            reason;
    tn_meta_t            meta;
    logic [PKT_ID_W-1:0] id;
  } slot_info_t;

  function automatic logic [SLOT_IDX_W-1:0] slot_inc(input logic [SLOT_IDX_W-1:0] slot);
    return (slot == SLOT_IDX_W'(SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // cell ring
  logic       [     SLOTS-1:0][CELL_DATA_W-1:0] slot_data_r;
  slot_info_t [     SLOTS-1:0]                  slot_info_r;
  slot_info_t                                   push_info;
  logic                                         push;
  logic                                         pop;
  logic       [SLOT_IDX_W-1:0]                  wr_ptr_r;
  logic       [SLOT_IDX_W-1:0]                  wr_ptr_nxt;
  logic       [SLOT_IDX_W-1:0]                  rd_ptr_r;
  logic       [SLOT_IDX_W-1:0]                  rd_ptr_nxt;
  logic       [SLOT_IDX_W-1:0]                  count_r;
  logic       [SLOT_IDX_W-1:0]                  count_nxt;

  // fill side
  tn_meta_t                                     meta_r;
  tn_meta_t                                     meta_nxt;
  logic                                         meta_valid_r;
  logic                                         meta_valid_nxt;
  tn_meta_t                                     pkt_meta_r;
  tn_meta_t                                     pkt_meta_nxt;
  tn_meta_t                                     beat_meta;
  logic                                         in_pkt_r;
  logic                                         in_pkt_nxt;
  logic                                         discard_r;
  logic                                         discard_nxt;
  tn_drop_e                                     discard_reason_r;
  tn_drop_e                                     discard_reason_nxt;
  logic                                         over_r;
  logic                                         over_nxt;
  logic       [   BYTES_W-1:0]                  bytes_r;
  logic       [   BYTES_W-1:0]                  bytes_nxt;
  logic       [   BYTES_W-1:0]                  bytes_sum;
  logic       [BEAT_IDX_W-1:0]                  beat_r;
  logic       [BEAT_IDX_W-1:0]                  beat_nxt;
  logic       [  PKT_ID_W-1:0]                  fill_id_r;
  logic       [  PKT_ID_W-1:0]                  fill_id_nxt;
  logic       [KEEP_CNT_W-1:0]                  keep_count;
  logic       [    DATA_W-1:0]                  beat_data;
  logic                                         beat_fire;
  logic                                         beat_write;
  logic                                         doom_fill;
  logic                                         discarding;
  logic                                         passes_limit;

  // request side
  slot_info_t                                   head;
  logic                                         head_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_info_t                                   next_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         next_valid;
  logic                                         next_doomed;
  logic                                         doom_kept;
  logic                                         granted;
  logic                                         write_cell;
  logic       [    CELL_W-1:0]                  gnt_cell;
  logic                                         req_r;
  logic                                         req_nxt;
  logic                                         req_cell_r;
  logic                                         req_cell_nxt;
  logic                                         req_last_r;
  logic                                         req_last_nxt;
  logic                                         req_doomed_r;
  logic                                         req_doomed_nxt;
  logic                                         skip_r;
  logic                                         skip_nxt;
  logic                                         gnt_cell_r;
  logic                                         gnt_doomed_r;
  logic                                         doom_r;
  logic                                         doom_nxt;
  logic       [  PKT_ID_W-1:0]                  doom_id_r;
  logic       [  PKT_ID_W-1:0]                  doom_id_nxt;
  logic       [   NCELL_W-1:0]                  cells_r;
  logic       [   NCELL_W-1:0]                  cells_nxt;
  logic       [    CELL_W-1:0]                  head_cell_r;
  logic       [    CELL_W-1:0]                  head_cell_nxt;
  logic       [    CELL_W-1:0]                  prev_cell_r;
  logic       [    CELL_W-1:0]                  prev_cell_nxt;

  // fill side
  assign o_meta_ready = i_init_done && !meta_valid_r;
  assign o_rx_tready  = i_init_done && count_r != SLOT_IDX_W'(SLOTS) && (in_pkt_r || meta_valid_r);
  assign beat_fire    = i_rx_tvalid && o_rx_tready;
  assign beat_meta    = in_pkt_r ? pkt_meta_r : meta_r;
  assign doom_fill    = doom_r && doom_id_r == fill_id_r && in_pkt_r;
  assign discarding   = (in_pkt_r && discard_r) || doom_fill;

  always_comb begin
    keep_count = KEEP_CNT_W'($countones(i_rx_tkeep));
    bytes_sum = (in_pkt_r ? bytes_r : '0) + (i_rx_tlast ? BYTES_W'(keep_count) : BYTES_W'(KEEP_W));
    passes_limit = !over_r && bytes_sum > BYTES_W'(MAX_PKT_BYTES);
    for (int k = 0; k < KEEP_W; k++) begin
      beat_data[k*8+:8] = i_rx_tkeep[k] ? i_rx_tdata[k*8+:8] : 8'h00;
    end
  end

  always_comb begin
    meta_nxt = meta_r;
    meta_valid_nxt = meta_valid_r;
    pkt_meta_nxt = pkt_meta_r;
    in_pkt_nxt = in_pkt_r;
    discard_nxt = discard_r;
    discard_reason_nxt = discard_reason_r;
    over_nxt = over_r;
    bytes_nxt = bytes_r;
    beat_nxt = beat_r;
    fill_id_nxt = fill_id_r;
    beat_write = 1'b0;
    push = 1'b0;
    push_info = '{
        last: 1'b1,
        marker: 1'b1,
        bytes: '0,
        reason: DROP_NONE,
        meta: beat_meta,
        id: fill_id_r
    };

    if (i_meta_valid && o_meta_ready) begin
      meta_nxt       = i_meta;
      meta_valid_nxt = 1'b1;
    end

    // a doom seen by the request side ends the filling of this packet
    if (doom_fill && !discard_r) begin
      discard_nxt        = 1'b1;
      discard_reason_nxt = DROP_INGRESS;
      beat_nxt           = '0;
    end

    if (beat_fire) begin
      if (!in_pkt_r) begin
        pkt_meta_nxt   = meta_r;
        meta_valid_nxt = 1'b0;
        in_pkt_nxt     = 1'b1;
      end
      if (!over_r) bytes_nxt = bytes_sum;
      if (passes_limit) over_nxt = 1'b1;
      push_info.bytes = over_r ? bytes_r : bytes_sum;

      if (discarding) begin
        push_info.reason = discard_r ? discard_reason_r : DROP_INGRESS;
        push = i_rx_tlast;
      end else if (passes_limit) begin
        discard_nxt        = 1'b1;
        discard_reason_nxt = DROP_OVERSIZE;
        beat_nxt           = '0;
        push_info.reason   = DROP_OVERSIZE;
        push               = i_rx_tlast;
      end else if (i_rx_tlast && i_rx_tkeep == '0 && beat_r == '0) begin
        // an empty last beat on a cell boundary opens no cell, so only the end marker is queued
        push_info.reason = (i_rx_tuser || !in_pkt_r) ? DROP_ERROR : DROP_NONE;
        push             = 1'b1;
      end else begin
        beat_write       = 1'b1;
        beat_nxt         = beat_r + 1'b1;
        push_info.last   = i_rx_tlast;
        push_info.marker = 1'b0;
        push_info.reason = (i_rx_tlast && i_rx_tuser) ? DROP_ERROR : DROP_NONE;
        push             = i_rx_tlast || beat_r == BEAT_IDX_W'(BEATS_PER_CELL - 1);
        if (push) beat_nxt = '0;
      end

      if (i_rx_tlast) begin
        in_pkt_nxt  = 1'b0;
        discard_nxt = 1'b0;
        over_nxt    = 1'b0;
        beat_nxt    = '0;
        fill_id_nxt = fill_id_r + 1'b1;
      end
    end
  end

  // request side
  // The request of a head is registered, so it is decided in the cycle before
  // from the head left after that cycle's pop and push. A grant arrives a cycle
  // after the request and is carried out with the flags of that request, even
  // when a doom seen in between has changed the registered request.
  assign head_valid = count_r != '0;
  assign head       = slot_info_r[rd_ptr_r];
  assign granted    = i_gnt != '0;
  assign write_cell = granted && gnt_cell_r;
  assign gnt_cell   = i_gnt[1] ? i_alloc_cell[1] : i_alloc_cell[0];
  assign pop        = granted || skip_r;

  always_comb begin
    next_valid  = count_nxt != '0;
    next_head   = (push && count_r == SLOT_IDX_W'(pop)) ? push_info : slot_info_r[rd_ptr_nxt];
    doom_kept   = doom_r && !(pop && head.last);

    next_doomed = next_valid && doom_kept && doom_id_r == next_head.id;
    // an oversize marker keeps its reason, which was known before any later doom
    if (next_valid && !(next_head.marker && next_head.reason == DROP_OVERSIZE)
        && 32'(next_head.meta.pg) < NUM_CLASSES) begin
      next_doomed = next_doomed || i_doom[next_head.meta.pg[$clog2(NUM_CLASSES)-1:0]];
    end

    skip_nxt       = next_doomed && !next_head.last;
    req_nxt        = next_valid && !skip_nxt;
    req_cell_nxt   = req_nxt && !next_head.marker && !next_doomed;
    req_last_nxt   = req_nxt && next_head.last;
    req_doomed_nxt = next_doomed;
  end

  always_comb begin
    doom_nxt      = doom_kept;
    doom_id_nxt   = doom_id_r;
    cells_nxt     = cells_r;
    head_cell_nxt = head_cell_r;
    prev_cell_nxt = prev_cell_r;

    // a doomed packet stays doomed to its end, so the marker request is kept
    if (next_doomed) begin
      doom_nxt    = 1'b1;
      doom_id_nxt = next_head.id;
    end

    if (write_cell) begin
      if (cells_r == '0) head_cell_nxt = gnt_cell;
      prev_cell_nxt = gnt_cell;
      cells_nxt     = cells_r + 1'b1;
    end

    if (pop && head.last) cells_nxt = '0;
  end

  assign o_req      = req_r;
  assign o_req_cell = req_cell_r;
  assign o_req_last = req_last_r;
  assign o_gnt_cell = gnt_cell_r;

  // lane entry, taken by the parent for the granted column
  always_comb begin
    o_wr.valid      = gnt_cell_r;
    o_wr.port       = i_port;
    o_wr.addr       = gnt_cell;
    o_wr.link_valid = cells_r != '0;
    o_wr.link_prev  = prev_cell_r;
    o_wr_data       = slot_data_r[rd_ptr_r];

    o_charge.valid  = gnt_cell_r;
    o_charge.port   = i_port;
    o_charge.pg     = head.meta.pg;

    o_pkt.valid     = head.last;
    o_pkt.port      = i_port;
    o_pkt.meta      = head.meta;
    o_pkt.head      = (cells_r != '0) ? head_cell_r : (gnt_cell_r ? gnt_cell : '0);
    o_pkt.tail      = gnt_cell_r ? gnt_cell : ((cells_r != '0) ? prev_cell_r : '0);
    o_pkt.bytes     = head.bytes;
    o_pkt.cells     = cells_r + NCELL_W'(gnt_cell_r);
    o_pkt.reason    = gnt_doomed_r ? DROP_INGRESS : head.reason;
  end

  // ring pointers
  always_comb begin
    wr_ptr_nxt = push ? slot_inc(wr_ptr_r) : wr_ptr_r;
    rd_ptr_nxt = pop ? slot_inc(rd_ptr_r) : rd_ptr_r;
    count_nxt  = count_r + SLOT_IDX_W'(push) - SLOT_IDX_W'(pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r         <= '0;
      rd_ptr_r         <= '0;
      count_r          <= '0;
      slot_info_r      <= '0;
      meta_r           <= '0;
      meta_valid_r     <= 1'b0;
      pkt_meta_r       <= '0;
      in_pkt_r         <= 1'b0;
      discard_r        <= 1'b0;
      discard_reason_r <= DROP_NONE;
      over_r           <= 1'b0;
      bytes_r          <= '0;
      beat_r           <= '0;
      fill_id_r        <= '0;
      doom_r           <= 1'b0;
      doom_id_r        <= '0;
      cells_r          <= '0;
      head_cell_r      <= '0;
      prev_cell_r      <= '0;
      req_r            <= 1'b0;
      req_cell_r       <= 1'b0;
      req_last_r       <= 1'b0;
      req_doomed_r     <= 1'b0;
      skip_r           <= 1'b0;
      gnt_cell_r       <= 1'b0;
      gnt_doomed_r     <= 1'b0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
      if (push) slot_info_r[wr_ptr_r] <= push_info;
      meta_r           <= meta_nxt;
      meta_valid_r     <= meta_valid_nxt;
      pkt_meta_r       <= pkt_meta_nxt;
      in_pkt_r         <= in_pkt_nxt;
      discard_r        <= discard_nxt;
      discard_reason_r <= discard_reason_nxt;
      over_r           <= over_nxt;
      bytes_r          <= bytes_nxt;
      beat_r           <= beat_nxt;
      fill_id_r        <= fill_id_nxt;
      doom_r           <= doom_nxt;
      doom_id_r        <= doom_id_nxt;
      cells_r          <= cells_nxt;
      head_cell_r      <= head_cell_nxt;
      prev_cell_r      <= prev_cell_nxt;
      req_r            <= req_nxt;
      req_cell_r       <= req_cell_nxt;
      req_last_r       <= req_last_nxt;
      req_doomed_r     <= req_doomed_nxt;
      skip_r           <= skip_nxt;
      gnt_cell_r       <= req_cell_r;
      gnt_doomed_r     <= req_doomed_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_write) slot_data_r[wr_ptr_r][beat_r*DATA_W+:DATA_W] <= beat_data;
  end

  // assertions
  ring_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pop || head_valid);

  ring_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !push || count_r != SLOT_IDX_W'(SLOTS));

  grant_one_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_gnt[0] && i_gnt[1]));

  grant_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !granted || $past(req_r));

  grant_not_with_skip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(granted && $past(skip_r)));

  skip_of_doomed_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !skip_r || (doom_r && doom_id_r == head.id));

  marker_writes_no_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !write_cell || !head.marker);

  request_of_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(req_r || skip_r) || head_valid);

  meta_held_at_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(beat_fire && !in_pkt_r) || meta_valid_r);

  packet_cells_in_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cells_r <= NCELL_W'(MAX_PKT_CELLS));

  admitted_cells_match_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(granted && head.last && (o_pkt.reason == DROP_NONE || o_pkt.reason == DROP_ERROR))
    || o_pkt.cells == NCELL_W'((32'(o_pkt.bytes) + CELL_BYTES - 1) >> CELL_SHIFT));

  ready_low_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init_done || (!o_rx_tready && !o_meta_ready));

endmodule
