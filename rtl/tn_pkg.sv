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
    DROP_MCAST        = 4'd9,
    DROP_PENDING_FULL = 4'd10,
    DROP_BAD_DEST     = 4'd11
  } tn_drop_e;

  localparam int unsigned NUM_DROP_REASONS = 16;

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
    logic               shared;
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

  typedef struct packed {
    logic               valid;
    logic [QUEUE_W-1:0] qid;
  } tn_mark_evt_t;

  // ingress (priority group) profile, shared by every ingress port
  typedef struct packed {
    logic               lossless;
    logic [COUNT_W-1:0] min;
    logic [COUNT_W-1:0] headroom;
    logic [COUNT_W-1:0] xoff;
    logic [COUNT_W-1:0] xon;
    logic [ALPHA_W-1:0] alpha;
    logic [COUNT_W-1:0] desc_xoff;
    logic [COUNT_W-1:0] desc_xon;
  } tn_pg_cfg_t;

  // egress queue profile per class, shared by every egress port
  typedef struct packed {
    logic                               lossless;
    logic [COUNT_W-1:0]                 min;
    logic [NUM_COLORS-1:0][ALPHA_W-1:0] alpha;
    logic [COUNT_W-1:0]                 desc_min;
    logic [ALPHA_W-1:0]                 desc_alpha;
    logic [COUNT_W-1:0]                 mark;
  } tn_q_cfg_t;

  typedef struct packed {
    logic [COUNT_W-1:0] shared_size;
    logic [COUNT_W-1:0] desc_reserve;
  } tn_glb_cfg_t;

  // scheduler settings per queue; a larger group number is served first
  typedef struct packed {
    logic [QUANTUM_W-1:0] quantum;
    logic [CLASS_W-1:0]   group;
  } tn_sch_cfg_t;

endpackage
