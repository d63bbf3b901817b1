module tn_adm_dec
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned CLASS_IDX_W = $clog2(NUM_CLASSES),
    localparam int unsigned PEND_ROOM_N = 4,
    localparam int unsigned NUM_HITS    = 4,
    localparam int unsigned POOL_N      = 3 * NUM_PORTS + 1
) (
    input  logic     [          1:0]                                i_valid,
    input  tn_drop_e [          1:0]                                i_reason,
    input  logic     [          1:0][  NUM_PORTS-1:0]               i_copies,
    input  logic     [          1:0][  NUM_PORTS-1:0]               i_lossless,
    input  logic     [          1:0]                                i_mcast,
    input  logic     [          1:0][     PORT_W-1:0]               i_port,
    input  logic     [          1:0][CLASS_IDX_W-1:0]               i_tc,
    input  logic     [          1:0]                                i_ecn,
    input  logic     [          1:0][  NUM_PORTS-1:0][NUM_HITS-1:0] i_over_cells,
    input  logic     [          1:0][  NUM_PORTS-1:0][NUM_HITS-1:0] i_marked,
    input  logic     [          1:0][  NUM_PORTS-1:0][NUM_HITS-1:0] i_over_desc,
    input  logic     [NUM_PORTS-1:0][   NUM_HITS-1:0]               i_over_cells_first,
    input  logic     [NUM_PORTS-1:0][   NUM_HITS-1:0]               i_marked_first,
    input  logic     [NUM_PORTS-1:0][   NUM_HITS-1:0]               i_over_desc_first,
    input  logic     [          1:0][     POOL_N-1:0]               i_pool_short,
    input  logic     [          1:0]                                i_pcnt_busy,
    input  logic     [          1:0]                                i_prev_admit,
    input  logic     [          1:0]                                i_prev_entry,
    input  logic     [          1:0][  NUM_PORTS-1:0]               i_prev_copies,
    input  logic     [          1:0][     PORT_W-1:0]               i_prev_port,
    input  logic     [          1:0][CLASS_IDX_W-1:0]               i_prev_tc,
    input  logic     [          1:0][PEND_ROOM_N-1:0]               i_pend_full,
    output tn_drop_e [          1:0]                                o_reason,
    output logic     [          1:0]                                o_entry,
    output logic     [          1:0]                                o_admit,
    output logic     [          1:0][  NUM_PORTS-1:0]               o_copies,
    output logic     [          1:0][  NUM_PORTS-1:0]               o_over_cells,
    output logic     [          1:0][  NUM_PORTS-1:0]               o_over_desc,
    output logic     [          1:0][  NUM_PORTS-1:0]               o_mark
);

  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned POOL_W = $clog2(2 * NUM_PORTS + 1);
  localparam int unsigned COPY_CNT_W = $clog2(NUM_PORTS + 1);

  typedef logic [NUM_PORTS-1:0] port_mask_t;

  // The compares against the limits were made in the slack stage for every way the decisions
  // of the cycle before can hit a queue, and the hits pick one here. Lane 1 sees lane 0 through
  // the late terms only: lane 0's copy count, its entry and its charge per port. Both versions
  // of each lane 1 compare are built and one is picked.
  always_comb begin
    logic [NUM_LANES-1:0][NUM_PORTS-1:0][NUM_LANES-1:0] hit;
    logic [POOL_W-1:0] pend_pool;
    logic [1:0] pend_entries;
    port_mask_t [NUM_LANES-1:0] over_cells;
    port_mask_t [NUM_LANES-1:0] over_desc;
    port_mask_t [NUM_LANES-1:0] marked;
    logic [NUM_LANES-1:0] entry;
    logic first_pend_full;
    logic first_pool_full;
    logic [NUM_LANES-1:0] same_source;
    logic first_entry;
    logic [COPY_CNT_W-1:0] first_copies;
    logic same_tc;
    logic entry_with_first;
    logic pend_full_alone;
    logic pend_full_with_first;
    logic [NUM_PORTS:0] pool_short;
    port_mask_t over_cells_with_first;
    port_mask_t over_desc_with_first;
    port_mask_t marked_with_first;
    port_mask_t first_kept;
    port_mask_t second_kept;
    port_mask_t first_here;
    port_mask_t cells_hit;
    port_mask_t desc_hit;
    port_mask_t mark_hit;

    // decisions of the cycle before
    pend_pool = '0;
    pend_entries = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      if (i_prev_admit[k]) begin
        pend_pool = pend_pool + POOL_W'(tn_count_copies(MAX_PORTS'(i_prev_copies[k])));
        pend_entries = pend_entries + 2'(i_prev_entry[k]);
      end
    end

    for (int l = 0; l < NUM_LANES; l++) begin
      same_source[l] = 1'b0;
      for (int k = 0; k < NUM_LANES; k++) begin
        same_source[l] |= i_prev_admit[k] && i_prev_entry[k] && i_prev_port[k] == i_port[l]
            && i_prev_tc[k] == i_tc[l];
      end
      for (int e = 0; e < NUM_PORTS; e++) begin
        for (int k = 0; k < NUM_LANES; k++) begin
          hit[l][e][k] = i_prev_admit[k] && i_prev_copies[k][e] && i_prev_tc[k] == i_tc[l];
        end
      end
    end

    o_reason = i_reason;
    o_over_cells = '0;
    o_over_desc = '0;
    o_mark = '0;

    // lane 0
    entry[0] = i_mcast[0] || i_pcnt_busy[0] || same_source[0];
    first_pend_full = i_pend_full[0][pend_entries];
    first_pool_full = i_pool_short[0][pend_pool];
    for (int e = 0; e < NUM_PORTS; e++) begin
      over_cells[0][e] = i_over_cells[0][e][hit[0][e]];
      over_desc[0][e] = i_over_desc[0][e][hit[0][e]];
      marked[0][e] = i_marked[0][e][hit[0][e]];
    end

    // lane 1, with lane 0's terms taken late
    same_tc = i_tc[0] == i_tc[1];
    entry[1] = i_mcast[1] || i_pcnt_busy[1] || same_source[1];
    entry_with_first = entry[1] || (i_port[1] == i_port[0] && same_tc);
    pend_full_alone = i_pend_full[1][pend_entries];
    pend_full_with_first = i_pend_full[1][pend_entries+2'(1)];

    // lane 1's pool check for every copy count lane 0 can take, picked late by that count
    pool_short = (NUM_PORTS + 1)'(i_pool_short[1] >> pend_pool);
    for (int e = 0; e < NUM_PORTS; e++) begin
      over_cells[1][e] = i_over_cells[1][e][hit[1][e]];
      over_desc[1][e] = i_over_desc[1][e][hit[1][e]];
      marked[1][e] = i_marked[1][e][hit[1][e]];
      over_cells_with_first[e] = i_over_cells_first[e][hit[1][e]];
      over_desc_with_first[e] = i_over_desc_first[e][hit[1][e]];
      marked_with_first[e] = i_marked_first[e][hit[1][e]];
    end

    // lane 0 result
    o_entry[0] = entry[0];
    if (i_reason[0] == DROP_NONE && i_copies[0] != '0) begin
      if (entry[0] && first_pend_full) begin
        o_reason[0] = DROP_PENDING_FULL;
      end else if (first_pool_full) begin
        o_reason[0] = DROP_DESC_POOL;
      end
    end
    first_kept = i_copies[0] & ~(~i_lossless[0] & (over_cells[0] | over_desc[0]));
    if (o_reason[0] == DROP_NONE) begin
      o_over_cells[0] = i_copies[0] & ~i_lossless[0] & over_cells[0];
      o_over_desc[0] = i_copies[0] & ~i_lossless[0] & ~over_cells[0] & over_desc[0];
      o_copies[0] = first_kept;
      o_mark[0] = i_ecn[0] ? o_copies[0] & marked[0] : '0;
    end else begin
      o_copies[0] = '0;
    end
    // Lane 0's copies are counted before its pool and pending checks settle and gated by them
    // after, so that this count runs beside the count of the decisions before.
    first_copies = o_reason[0] == DROP_NONE ? COPY_CNT_W'(tn_count_copies(MAX_PORTS'(first_kept))) :
        '0;
    first_entry = i_valid[0] && o_reason[0] == DROP_NONE && first_kept != '0 && entry[0];

    // lane 1 result
    if (first_entry && entry_with_first) entry[1] = 1'b1;
    o_entry[1] = entry[1];
    if (i_reason[1] == DROP_NONE && i_copies[1] != '0) begin
      if (entry[1] && (first_entry ? pend_full_with_first : pend_full_alone)) begin
        o_reason[1] = DROP_PENDING_FULL;
      end else if (pool_short[first_copies]) begin
        o_reason[1] = DROP_DESC_POOL;
      end
    end
    first_here = i_valid[0] && same_tc ? o_copies[0] : '0;
    cells_hit = (first_here & over_cells_with_first) | (~first_here & over_cells[1]);
    desc_hit = (first_here & over_desc_with_first) | (~first_here & over_desc[1]);
    mark_hit = (first_here & marked_with_first) | (~first_here & marked[1]);
    second_kept = i_copies[1] & ~(~i_lossless[1] & (cells_hit | desc_hit));
    if (o_reason[1] == DROP_NONE) begin
      o_over_cells[1] = i_copies[1] & ~i_lossless[1] & cells_hit;
      o_over_desc[1] = i_copies[1] & ~i_lossless[1] & ~cells_hit & desc_hit;
      o_copies[1] = second_kept;
      o_mark[1] = i_ecn[1] ? o_copies[1] & mark_hit : '0;
    end else begin
      o_copies[1] = '0;
    end

    // admit from the masks before the reason gating, for timing
    o_admit[0] = i_valid[0] && o_reason[0] == DROP_NONE && first_kept != '0;
    o_admit[1] = i_valid[1] && o_reason[1] == DROP_NONE && second_kept != '0;
  end
endmodule
