package tn_pkg;

  // fixed sizes
  localparam int unsigned MAX_PORTS = 16;
  localparam int unsigned NUM_BANKS = 8;
  localparam int unsigned DATA_W = 64;
  localparam int unsigned KEEP_W = DATA_W / 8;
  localparam int unsigned CELL_BYTES = 128;
  localparam int unsigned CELL_DATA_W = CELL_BYTES * 8;
  localparam int unsigned BEATS_PER_CELL = CELL_BYTES / KEEP_W;
  localparam int unsigned MAX_PKT_BYTES = 9216;
  localparam int unsigned MAX_PKT_CELLS = MAX_PKT_BYTES / CELL_BYTES;

  // discarded chains a port may have between its discard and a release walker
  localparam int unsigned EGR_CREDITS = 2;
  localparam int unsigned EGR_CREDIT_W = $clog2(EGR_CREDITS + 1);

  // field widths, sized for the largest build; unused upper bits are zero
  localparam int unsigned PORT_W = 4;
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned CELL_W = 15;
  localparam int unsigned GROUP_W = 12;
  localparam int unsigned QUEUE_W = PORT_W + CLASS_W;
  localparam int unsigned BYTES_W = 14;
  localparam int unsigned NCELL_W = 7;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned ALPHA_W = 4;
  localparam int unsigned QUANTUM_W = 16;
  localparam int unsigned NUM_COLORS = 3;

  // multicast
  localparam int unsigned PEND_DEPTH = 1024;
  localparam int unsigned PEND_CNT_W = $clog2(PEND_DEPTH + 1);
  localparam int unsigned REF_W = $clog2(MAX_PORTS + 1);

  // threshold profiles
  localparam int unsigned NUM_PROFILES = 8;
  localparam int unsigned PROFILE_W = $clog2(NUM_PROFILES);

  // shapers: rates in bytes per cycle with RATE_FRAC_W fraction bits, bursts in bytes
  localparam int unsigned RATE_W = 20;
  localparam int unsigned RATE_FRAC_W = 16;
  localparam int unsigned BURST_W = 20;
  localparam int unsigned WIRE_OVERHEAD = 20;

  // watchdog
  localparam int unsigned WD_TIME_W = 16;
  localparam int unsigned WD_PRESCALE_W = 16;

  // handshake slack: a receiver that drops its ready in cycle t still takes
  // this many lane entries from t+1 on
  localparam int unsigned PKT_SKID = 16;

  // selected packets a port may hold ahead of its egress stream
  localparam int unsigned SEL_DEPTH = 2;

  // cells by which the free shared count can fall while a packet is being decided
  localparam int unsigned FREE_MARGIN = 16;

  // alpha codes: alpha = 2^(code - ALPHA_ONE), codes above ALPHA_MAX act as ALPHA_MAX
  localparam int unsigned ALPHA_ONE = 7;
  localparam int unsigned ALPHA_MAX = 10;

  // apb
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  typedef enum logic [1:0] {
    COLOR_GREEN  = 2'd0,
    COLOR_YELLOW = 2'd1,
    COLOR_RED    = 2'd2
  } tn_color_e;

  // forwarding-pipeline metadata, one word per packet
  typedef struct packed {
    logic               mcast;
    logic [GROUP_W-1:0] dest;
    logic [CLASS_W-1:0] tc;
    tn_color_e          color;
    logic               ecn;
    logic [CLASS_W-1:0] pg;
  } tn_meta_t;

  typedef enum logic [3:0] {
    DROP_NONE         = 4'd0,
    DROP_ERROR        = 4'd1,
    DROP_OVERSIZE     = 4'd2,
    DROP_INGRESS      = 4'd3,
    DROP_HEADROOM     = 4'd4,
    DROP_QUEUE_CELLS  = 4'd5,
    DROP_QUEUE_DESC   = 4'd6,
    DROP_DESC_POOL    = 4'd7,
    DROP_FLUSH        = 4'd8,
    DROP_PENDING_FULL = 4'd10,
    DROP_BAD_DEST     = 4'd11,
    DROP_WATCHDOG     = 4'd12
  } tn_drop_e;

  localparam int unsigned NUM_DROP_REASONS = 16;

  // error pulses to tn_csr, bit positions in i_error
  localparam int unsigned ERROR_W = 16;
  typedef enum logic [3:0] {
    ERR_ADM_COUNT = 4'd0,
    ERR_FL        = 4'd1,
    ERR_BUF_LINK  = 4'd2,
    ERR_QM        = 4'd3,
    ERR_MCR       = 4'd4,
    ERR_EGR       = 4'd5
  } tn_error_e;

  // cell write lane, tn_ing to tn_buf (data travels beside it)
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    logic [CELL_W-1:0] addr;
    logic              link_valid;
    logic [CELL_W-1:0] link_prev;
  } tn_cell_wr_t;

  // one cell charged to an ingress (port, priority group)
  typedef struct packed {
    logic               valid;
    logic [PORT_W-1:0]  port;
    logic [CLASS_W-1:0] pg;
  } tn_charge_t;

  // one cell returned to the free lists and to its ingress (port, group)
  typedef struct packed {
    logic               valid;
    logic [CELL_W-1:0]  addr;
    logic [PORT_W-1:0]  port;
    logic [CLASS_W-1:0] pg;
  } tn_free_t;

  // end-of-packet descriptor, tn_ing to tn_adm
  typedef struct packed {
    logic               valid;
    logic [PORT_W-1:0]  port;
    tn_meta_t           meta;
    logic [CELL_W-1:0]  head;
    logic [CELL_W-1:0]  tail;
    logic [BYTES_W-1:0] bytes;
    logic [NCELL_W-1:0] cells;
    tn_drop_e           reason;
  } tn_pkt_t;

  // queue descriptor, one per admitted copy
  typedef struct packed {
    logic [CELL_W-1:0]  head;
    logic [CELL_W-1:0]  tail;
    logic [BYTES_W-1:0] bytes;
    logic [NCELL_W-1:0] cells;
    logic               mark;
    logic [REF_W-1:0]   copies;
    logic [PORT_W-1:0]  port;
    logic [CLASS_W-1:0] pg;
  } tn_desc_t;

  typedef struct packed {
    logic               valid;
    logic [QUEUE_W-1:0] qid;
    tn_desc_t           desc;
  } tn_enq_t;

  typedef struct packed {
    logic               valid;
    logic [QUEUE_W-1:0] qid;
  } tn_deq_t;

  // chain of a dropped packet for the release engine
  typedef struct packed {
    logic               valid;
    logic [CELL_W-1:0]  head;
    logic [NCELL_W-1:0] cells;
    logic [PORT_W-1:0]  port;
    logic [CLASS_W-1:0] pg;
  } tn_rel_t;

  // cell read return, tn_buf to tn_egr (data travels beside it)
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    logic [CELL_W-1:0] addr;
    logic [CELL_W-1:0] next;
  } tn_rd_ret_t;

  // link-only read for the release engine
  typedef struct packed {
    logic              valid;
    logic [CELL_W-1:0] addr;
  } tn_lnk_req_t;

  typedef struct packed {
    logic              valid;
    logic [CELL_W-1:0] addr;
    logic [CELL_W-1:0] next;
  } tn_lnk_ret_t;

  // drop, discard and mark events for the counters
  typedef struct packed {
    logic               valid;
    tn_drop_e           reason;
    logic               queue_valid;
    logic [QUEUE_W-1:0] qid;
    logic [PORT_W-1:0]  port;
    logic [CLASS_W-1:0] pg;
  } tn_drop_evt_t;

  // copies marked at admission, one bit per egress port
  typedef struct packed {
    logic [CLASS_W-1:0]   tc;
    logic [MAX_PORTS-1:0] ports;
  } tn_mark_evt_t;

  // copies dropped at admission, one mask per reason
  typedef struct packed {
    logic [CLASS_W-1:0]   tc;
    logic [MAX_PORTS-1:0] cells;
    logic [MAX_PORTS-1:0] desc;
    logic [MAX_PORTS-1:0] flush;
    logic [MAX_PORTS-1:0] watchdog;
  } tn_copy_drop_t;

  // group table lookup by admission
  typedef struct packed {
    logic               valid;
    logic [GROUP_W-1:0] group;
  } tn_grp_rd_t;

  // group table write at a commit
  typedef struct packed {
    logic                 valid;
    logic [GROUP_W-1:0]   group;
    logic [MAX_PORTS-1:0] ports;
  } tn_grp_wr_t;

  // admitted packet pushed into the pending queue
  typedef struct packed {
    logic                 valid;
    logic [MAX_PORTS-1:0] copies;
    logic [MAX_PORTS-1:0] mark;
    logic [CLASS_W-1:0]   tc;
    logic                 lossless;
    tn_desc_t             desc;
  } tn_pend_t;

  // pending entry whose last copy reached tn_qm
  typedef struct packed {
    logic               valid;
    logic [PORT_W-1:0]  port;
    logic [CLASS_W-1:0] tc;
    logic [CLASS_W-1:0] pg;
    logic               lossless;
  } tn_pend_done_t;

  // one finished shared copy, counted at its packet's last cell
  typedef struct packed {
    logic               valid;
    logic [CELL_W-1:0]  tail;
    logic [REF_W-1:0]   copies;
    logic [CELL_W-1:0]  head;
    logic [NCELL_W-1:0] cells;
    logic [PORT_W-1:0]  port;
    logic [CLASS_W-1:0] pg;
  } tn_ref_upd_t;

  // answer to a finished copy; last is set for the copy that completes the packet
  typedef struct packed {
    logic    valid;
    logic    last;
    tn_rel_t rel;
  } tn_ref_ret_t;

  // ingress profile, selected per (ingress port, priority group)
  typedef struct packed {
    logic                  lossless;
    logic [COUNT_W-1:0]    min;
    logic [COUNT_W-1:0]    headroom;
    logic [COUNT_W-1:0]    xoff;
    logic [COUNT_W-1:0]    xon;
    logic [ALPHA_W-1:0]    alpha;
    logic [COUNT_W-1:0]    desc_xoff;
    logic [COUNT_W-1:0]    desc_xon;
    logic [PEND_CNT_W-1:0] pend_xoff;
    logic [PEND_CNT_W-1:0] pend_xon;
  } tn_pg_cfg_t;

  // egress profile, selected per queue
  typedef struct packed {
    logic                               lossless;
    logic [COUNT_W-1:0]                 min;
    logic [NUM_COLORS-1:0][ALPHA_W-1:0] alpha;
    logic [COUNT_W-1:0]                 desc_min;
    logic [ALPHA_W-1:0]                 desc_alpha;
    logic [COUNT_W-1:0]                 mark;
  } tn_q_cfg_t;

  typedef struct packed {
    logic [COUNT_W-1:0]    shared_size;
    logic [COUNT_W-1:0]    desc_reserve;
    logic [PEND_CNT_W-1:0] pend_reserve;
  } tn_glb_cfg_t;

  // token bucket; a rate of zero turns a minimum shaper off and a maximum shaper into no limit
  typedef struct packed {
    logic [RATE_W-1:0]  rate;
    logic [BURST_W-1:0] burst;
  } tn_shaper_cfg_t;

  // scheduler settings per queue; a larger group number is served first
  typedef struct packed {
    logic [QUANTUM_W-1:0] quantum;
    logic [CLASS_W-1:0]   group;
    tn_shaper_cfg_t       min_shaper;
    tn_shaper_cfg_t       max_shaper;
  } tn_sch_cfg_t;

  // watchdog settings per class; times count prescaler ticks
  typedef struct packed {
    logic                 enable;
    logic                 drop;
    logic [WD_TIME_W-1:0] time_limit;
    logic [WD_TIME_W-1:0] recovery;
  } tn_wd_class_cfg_t;

  // step of an accounting count: up to two admissions and two releases of a full packet
  localparam int unsigned COUNT_STEP_W = NCELL_W + 1;

  // Count plus up less down, ups before downs, so the top is checked on the ups alone. A count
  // that would leave [0, max] is held at the bound it passed and the top bit flags the wrap.
  function automatic logic [COUNT_W:0] tn_count_step(input logic [COUNT_W-1:0] count,
                                                     input logic [COUNT_STEP_W-1:0] up,
                                                     input logic [COUNT_STEP_W-1:0] down);
    logic [COUNT_W:0] raised;
    logic [COUNT_W:0] sum;
    logic under;
    raised = {1'b0, count} + (COUNT_W + 1)'(up);
    under = raised < (COUNT_W + 1)'(down);
    sum = raised - (COUNT_W + 1)'(down);
    if (under) return {1'b1, COUNT_W'(0)};
    if (sum[COUNT_W]) return {1'b1, {COUNT_W{1'b1}}};
    return {raised[COUNT_W], sum[COUNT_W-1:0]};
  endfunction

  // copies in a port mask, which the caller widens to MAX_PORTS with zeros
  function automatic logic [REF_W-1:0] tn_count_copies(input logic [MAX_PORTS-1:0] mask);
    return REF_W'($countones(mask));
  endfunction

endpackage
