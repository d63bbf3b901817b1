module tn_mcr_pend
  import tn_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = 16,
    parameter int unsigned NUM_CLASSES = 8
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  tn_pend_t      [          1:0] i_pend,
    output tn_enq_t       [          1:0] o_enq,
    input  logic                          i_enq_ready,
    output tn_pend_done_t [          1:0] o_pend_done,
    output logic          [NUM_PORTS-1:0] o_port_busy,
    output logic                          o_overflow
);

  localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS);
  localparam int unsigned CLASS_IDX_W = $clog2(NUM_CLASSES);
  localparam int unsigned PTR_W = $clog2(PEND_DEPTH) + 1;
  localparam int unsigned HALF_DEPTH = PEND_DEPTH / 2;
  localparam int unsigned HALF_ADDR_W = $clog2(HALF_DEPTH);
  localparam int unsigned STAGE_DEPTH = 8;
  localparam int unsigned STAGE_IDX_W = $clog2(STAGE_DEPTH);
  localparam int unsigned STAGE_CNT_W = STAGE_IDX_W + 1;
  localparam int unsigned OWED_W = $clog2(PEND_DEPTH + 1);

  typedef struct packed {
    logic [NUM_PORTS-1:0] copies;
    logic [NUM_PORTS-1:0] mark;
    logic [REF_W-1:0]     count;
    logic [CLASS_W-1:0]   tc;
    logic                 lossless;
    logic [CELL_W-1:0]    head;
    logic [CELL_W-1:0]    tail;
    logic [BYTES_W-1:0]   bytes;
    logic [NCELL_W-1:0]   cells;
    logic [PORT_W-1:0]    port;
    logic [CLASS_W-1:0]   pg;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  function automatic logic [REF_W-1:0] ones(input logic [NUM_PORTS-1:0] mask);
    ones = '0;
    for (int p = 0; p < NUM_PORTS; p++) ones = ones + REF_W'(mask[p]);
  endfunction

  function automatic logic [PORT_IDX_W-1:0] index_of(input logic [NUM_PORTS-1:0] onehot);
    index_of = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (onehot[p]) index_of = index_of | PORT_IDX_W'(p);
    end
  endfunction

  // pushes past PEND_DEPTH held entries are dropped
  // held_r is rebuilt every cycle from the queue state, not from itself, so
  // a value written into it from a testbench lasts for one cycle only.
  logic [PTR_W:0] held;
  logic [PTR_W:0] held_r;
  logic [PTR_W:0] pend_room;
  logic [1:0] push;

  always_comb begin
    pend_room = (PTR_W + 1)'(PEND_DEPTH) - held_r;
    push[0] = i_pend[0].valid && pend_room != '0;
    push[1] = i_pend[1].valid && pend_room > (PTR_W + 1)'(push[0]);
    o_overflow = (i_pend[0].valid && !push[0]) || (i_pend[1].valid && !push[1]);
  end

  // pushes, the k-th kept lane to slot wr_ptr + k
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [1:0][PTR_W-1:0] push_slot;
  entry_t [1:0] push_entry;
  logic [1:0] bank_we;
  logic [1:0][HALF_ADDR_W-1:0] bank_waddr;
  entry_t [1:0] bank_wdata;

  always_comb begin
    push_slot[0] = wr_ptr_r;
    push_slot[1] = wr_ptr_r + PTR_W'(push[0]);
    wr_ptr_nxt   = wr_ptr_r + PTR_W'(push[0]) + PTR_W'(push[1]);
    for (int lane = 0; lane < 2; lane++) begin
      push_entry[lane].copies   = i_pend[lane].copies[NUM_PORTS-1:0];
      push_entry[lane].mark     = i_pend[lane].mark[NUM_PORTS-1:0];
      push_entry[lane].count    = ones(i_pend[lane].copies[NUM_PORTS-1:0]);
      push_entry[lane].tc       = i_pend[lane].tc;
      push_entry[lane].lossless = i_pend[lane].lossless;
      push_entry[lane].head     = i_pend[lane].desc.head;
      push_entry[lane].tail     = i_pend[lane].desc.tail;
      push_entry[lane].bytes    = i_pend[lane].desc.bytes;
      push_entry[lane].cells    = i_pend[lane].desc.cells;
      push_entry[lane].port     = i_pend[lane].desc.port;
      push_entry[lane].pg       = i_pend[lane].desc.pg;
    end
    bank_we    = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    for (int b = 0; b < 2; b++) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (push[lane] && push_slot[lane][0] == 1'(b)) begin
          bank_we[b]    = 1'b1;
          bank_waddr[b] = push_slot[lane][1+:HALF_ADDR_W];
          bank_wdata[b] = push_entry[lane];
        end
      end
    end
  end

  // fetch into the staging ring, at most two entries per cycle
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [PTR_W-1:0] stored;
  logic [STAGE_CNT_W-1:0] stage_count_r;
  logic [STAGE_CNT_W-1:0] stage_count_nxt;
  logic [1:0] fetch_count_r;
  logic [1:0] fetch_count;
  logic fetch_bank_r;
  logic [1:0] arrive_count_r;
  logic arrive_bank_r;
  entry_t [1:0] arrive_r;
  logic [STAGE_CNT_W:0] room;
  logic [1:0] bank_re;
  logic [1:0][HALF_ADDR_W-1:0] bank_raddr;
  logic [1:0][PTR_W-1:0] fetch_slot;
  entry_t [1:0] bank_rdata;

  always_comb begin
    stored = wr_ptr_r - rd_ptr_r;
    room = (STAGE_CNT_W + 1)'(STAGE_DEPTH) - (STAGE_CNT_W + 1)'(stage_count_r)
        - (STAGE_CNT_W + 1)'(fetch_count_r) - (STAGE_CNT_W + 1)'(arrive_count_r);
    if (stored >= PTR_W'(2) && room >= (STAGE_CNT_W + 1)'(2)) fetch_count = 2'd2;
    else if (stored != '0 && room != '0) fetch_count = 2'd1;
    else fetch_count = 2'd0;
    rd_ptr_nxt = rd_ptr_r + PTR_W'(fetch_count);
    bank_re = '0;
    bank_raddr = '0;
    for (int k = 0; k < 2; k++) begin
      fetch_slot[k] = rd_ptr_r + PTR_W'(k);
      if (2'(k) < fetch_count) begin
        bank_re[fetch_slot[k][0]] = 1'b1;
        bank_raddr[fetch_slot[k][0]] = fetch_slot[k][1+:HALF_ADDR_W];
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    tn_ram_1r1w #(
        .WIDTH(ENTRY_W),
        .DEPTH(HALF_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (bank_re[b]),
        .i_raddr(bank_raddr[b]),
        .o_rdata(bank_rdata[b]),
        .i_we   (bank_we[b]),
        .i_waddr(bank_waddr[b]),
        .i_wmask(1'b1),
        .i_wdata(bank_wdata[b])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
      fetch_count_r  <= '0;
      arrive_count_r <= '0;
    end else begin
      wr_ptr_r       <= wr_ptr_nxt;
      rd_ptr_r       <= rd_ptr_nxt;
      fetch_count_r  <= fetch_count;
      arrive_count_r <= fetch_count_r;
    end
    fetch_bank_r  <= rd_ptr_r[0];
    arrive_bank_r <= fetch_bank_r;
    arrive_r      <= bank_rdata;
  end

  // staging ring
  entry_t [STAGE_DEPTH-1:0] stage_r;
  logic [STAGE_DEPTH-1:0][NUM_PORTS-1:0] left_r;
  logic [STAGE_IDX_W-1:0] stage_head_r;
  logic [STAGE_IDX_W-1:0] stage_head_nxt;
  logic [STAGE_IDX_W-1:0] stage_tail_r;
  logic [STAGE_IDX_W-1:0] next_idx;

  assign next_idx = stage_head_r + 1'b1;

  // copies of the head entry and the next one
  entry_t head;
  entry_t next;
  logic head_valid;
  logic next_valid;
  logic [NUM_PORTS-1:0] head_first;
  logic [NUM_PORTS-1:0] head_rest;
  logic [NUM_PORTS-1:0] head_second;
  logic [NUM_PORTS-1:0] head_after;
  logic [NUM_PORTS-1:0] next_first;
  logic [NUM_PORTS-1:0] next_after;
  logic emit_head;
  logic emit_second;
  logic emit_next;
  logic head_done;
  logic next_done;
  logic [1:0] pops;
  entry_t [1:0] source;
  tn_enq_t [1:0] enq_nxt;
  tn_pend_done_t [1:0] done_nxt;

  always_comb begin
    head = stage_r[stage_head_r];
    next = stage_r[next_idx];
    head_valid = stage_count_r != '0;
    next_valid = stage_count_r >= STAGE_CNT_W'(2);
    head_first = left_r[stage_head_r] & (~left_r[stage_head_r] + 1'b1);
    head_rest = left_r[stage_head_r] & ~head_first;
    head_second = head_rest & (~head_rest + 1'b1);
    head_after = head_rest & ~head_second;
    next_first = left_r[next_idx] & (~left_r[next_idx] + 1'b1);
    next_after = left_r[next_idx] & ~next_first;

    emit_head = i_enq_ready && head_valid;
    emit_second = emit_head && head_rest != '0;
    emit_next = emit_head && head_rest == '0 && next_valid;
    head_done = emit_head && (head_rest == '0 || head_after == '0);
    next_done = emit_next && next_after == '0;
    pops = 2'(head_done) + 2'(next_done);

    enq_nxt = '0;
    enq_nxt[0].valid = emit_head;
    enq_nxt[0].qid = (QUEUE_W'(index_of(head_first)) << CLASS_IDX_W) |
        QUEUE_W'(head.tc[CLASS_IDX_W-1:0]);
    enq_nxt[0].desc.mark = |(head.mark & head_first);
    enq_nxt[1].valid = emit_second || emit_next;
    if (emit_next) begin
      enq_nxt[1].qid = (QUEUE_W'(index_of(next_first)) << CLASS_IDX_W) |
          QUEUE_W'(next.tc[CLASS_IDX_W-1:0]);
      enq_nxt[1].desc.mark = |(next.mark & next_first);
    end else begin
      enq_nxt[1].qid = (QUEUE_W'(index_of(head_second)) << CLASS_IDX_W) |
          QUEUE_W'(head.tc[CLASS_IDX_W-1:0]);
      enq_nxt[1].desc.mark = |(head.mark & head_second);
    end
    source[0] = head;
    source[1] = emit_next ? next : head;
    for (int lane = 0; lane < 2; lane++) begin
      enq_nxt[lane].desc.head   = source[lane].head;
      enq_nxt[lane].desc.tail   = source[lane].tail;
      enq_nxt[lane].desc.bytes  = source[lane].bytes;
      enq_nxt[lane].desc.cells  = source[lane].cells;
      enq_nxt[lane].desc.copies = source[lane].count;
      enq_nxt[lane].desc.port   = source[lane].port;
      enq_nxt[lane].desc.pg     = source[lane].pg;
    end

    done_nxt = '0;
    done_nxt[0].valid = head_done;
    done_nxt[0].port = head.port;
    done_nxt[0].tc = head.tc;
    done_nxt[0].pg = head.pg;
    done_nxt[0].lossless = head.lossless;
    done_nxt[1].valid = next_done;
    done_nxt[1].port = next.port;
    done_nxt[1].tc = next.tc;
    done_nxt[1].pg = next.pg;
    done_nxt[1].lossless = next.lossless;

    stage_head_nxt = stage_head_r + STAGE_IDX_W'(pops);
    stage_count_nxt = stage_count_r + STAGE_CNT_W'(arrive_count_r) - STAGE_CNT_W'(pops);
  end

  // registered entries join the tail while copies leave at the head
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_head_r  <= '0;
      stage_tail_r  <= '0;
      stage_count_r <= '0;
    end else begin
      stage_head_r  <= stage_head_nxt;
      stage_tail_r  <= stage_tail_r + STAGE_IDX_W'(arrive_count_r);
      stage_count_r <= stage_count_nxt;
    end
    for (int k = 0; k < 2; k++) begin
      if (2'(k) < arrive_count_r) begin
        stage_r[stage_tail_r+STAGE_IDX_W'(k)] <= arrive_r[arrive_bank_r^1'(k)];
        left_r[stage_tail_r+STAGE_IDX_W'(k)]  <= arrive_r[arrive_bank_r^1'(k)].copies;
      end
    end
    if (emit_head && !head_done) left_r[stage_head_r] <= head_after;
    if (emit_next && !next_done) left_r[next_idx] <= next_after;
  end

  // copies leave registered, and the done pulse follows one cycle later
  tn_pend_done_t [1:0] done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int lane = 0; lane < 2; lane++) begin
        o_enq[lane].valid <= 1'b0;
        done_r[lane].valid <= 1'b0;
        o_pend_done[lane].valid <= 1'b0;
      end
    end else begin
      o_enq       <= enq_nxt;
      done_r      <= done_nxt;
      o_pend_done <= done_r;
    end
  end

  // copies owed per egress port
  logic [NUM_PORTS-1:0][OWED_W-1:0] owed_r;
  logic [NUM_PORTS-1:0][OWED_W-1:0] owed_nxt;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      owed_nxt[p] = owed_r[p];
      for (int lane = 0; lane < 2; lane++) begin
        if (push[lane] && i_pend[lane].copies[p]) owed_nxt[p] = owed_nxt[p] + 1'b1;
        if (o_enq[lane].valid && o_enq[lane].qid[CLASS_IDX_W+:PORT_IDX_W] == PORT_IDX_W'(p)) begin
          owed_nxt[p] = owed_nxt[p] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r      <= '0;
      o_port_busy <= '0;
    end else begin
      owed_r <= owed_nxt;
      for (int p = 0; p < NUM_PORTS; p++) o_port_busy[p] <= owed_nxt[p] != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_r <= '0;
    else held_r <= held + (PTR_W + 1)'(push[0]) + (PTR_W + 1)'(push[1]) - (PTR_W + 1)'(pops);
  end

  // pending queue checks
  assign held = (PTR_W + 1)'(stored) + (PTR_W + 1)'(fetch_count_r) + (PTR_W + 1)'(arrive_count_r)
      + (PTR_W + 1)'(stage_count_r);

  for (genvar lane = 0; lane < 2; lane++) begin : gen_lane_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_pend[lane].valid || i_pend[lane].copies[NUM_PORTS-1:0] != '0);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_pend[lane].valid || (i_pend[lane].copies & ~MAX_PORTS'((1 << NUM_PORTS) - 1)) == '0);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) held <= (PTR_W + 1)'(PEND_DEPTH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_count_r <= STAGE_CNT_W'(STAGE_DEPTH));

endmodule
