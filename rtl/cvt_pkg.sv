package cvt_pkg;

  // configuration
  typedef struct packed {
    int unsigned lanes;
    int unsigned lookup_ports;
    int unsigned vtlb_entries;
    int unsigned stlb_sets;
    int unsigned stlb_ways;
    int unsigned sp_entries;
    int unsigned trk_entries;
    int unsigned walk_slots;
    int unsigned wc_entries;
    int unsigned sb_entries;
    int unsigned asid_width;
    bit          sv48;
    bit          napot;
    bit          hw_ad;
  } cvt_cfg_t;

  localparam cvt_cfg_t CvtDefaultCfg = '{
    lanes:        8,
    lookup_ports: 4,
    vtlb_entries: 32,
    stlb_sets:    256,
    stlb_ways:    4,
    sp_entries:   32,
    trk_entries:  16,
    walk_slots:   8,
    wc_entries:   16,
    sb_entries:   64,
    asid_width:   16,
    sv48:         1'b1,
    napot:        1'b1,
    hw_ad:        1'b1
  };

  // fixed widths; a smaller configuration uses the low part of each field
  localparam int unsigned NumLanes = 8;
  localparam int unsigned NumPorts = 4;
  localparam int unsigned NumSlots = 4;
  localparam int unsigned NumTags = 4;
  localparam int unsigned NumGens = 2;
  localparam int unsigned MaxTrk = 16;

  localparam int unsigned VaW = 64;
  localparam int unsigned PaW = 56;
  localparam int unsigned PgOffW = 12;
  localparam int unsigned PpnW = PaW - PgOffW;
  localparam int unsigned VpnW = 36;
  localparam int unsigned PgNumW = 44;
  localparam int unsigned AsidW = 16;
  localparam int unsigned TagW = 2;
  localparam int unsigned ElemIdxW = 9;
  localparam int unsigned SbIdxW = 6;
  localparam int unsigned SlotW = 2;
  localparam int unsigned TrkW = 4;
  localparam int unsigned WalkTagW = 3;
  localparam int unsigned WayW = 2;
  localparam int unsigned PteW = 64;
  localparam int unsigned CauseW = 4;
  localparam int unsigned CreditW = 5;

  typedef logic [VaW-1:0] va_t;
  typedef logic [PaW-1:0] pa_t;
  typedef logic [PpnW-1:0] ppn_t;
  typedef logic [VpnW-1:0] vpn_t;
  typedef logic [PgNumW-1:0] pgnum_t;
  typedef logic [AsidW-1:0] asid_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [ElemIdxW-1:0] elem_idx_t;
  typedef logic [SbIdxW-1:0] sb_idx_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [TrkW-1:0] trk_t;
  typedef logic [WalkTagW-1:0] walk_tag_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [PteW-1:0] pte_t;

  // architectural encodings
  typedef enum logic [3:0] {
    SatpBare = 4'd0,
    SatpSv39 = 4'd8,
    SatpSv48 = 4'd9,
    SatpSv57 = 4'd10
  } satp_mode_e;

  typedef enum logic [1:0] {
    PrivU = 2'd0,
    PrivS = 2'd1,
    PrivM = 2'd3
  } priv_e;

  typedef enum logic [CauseW-1:0] {
    CauseNone        = 4'd0,
    CauseLoadAccess  = 4'd5,
    CauseStoreAccess = 4'd7,
    CauseLoadPage    = 4'd13,
    CauseStorePage   = 4'd15
  } cause_e;

  typedef enum logic [2:0] {
    PgSize4K   = 3'd0,
    PgSize64K  = 3'd1,
    PgSize2M   = 3'd2,
    PgSize1G   = 3'd3,
    PgSize512G = 3'd4
  } pgsize_e;

  typedef enum logic [1:0] {
    OutcomeComplete = 2'd0,
    OutcomeTrap     = 2'd1,
    OutcomeTrim     = 2'd2,
    OutcomeFlush    = 2'd3
  } outcome_e;

  typedef enum logic {
    MemRead = 1'b0,
    MemCas  = 1'b1
  } mem_op_e;

  // pte fields
  localparam int unsigned PteBitV = 0;
  localparam int unsigned PteBitR = 1;
  localparam int unsigned PteBitW = 2;
  localparam int unsigned PteBitX = 3;
  localparam int unsigned PteBitU = 4;
  localparam int unsigned PteBitG = 5;
  localparam int unsigned PteBitA = 6;
  localparam int unsigned PteBitD = 7;
  localparam int unsigned PteBitPpnLo = 10;
  localparam int unsigned PteBitPpnHi = 53;
  localparam int unsigned PteBitRsvdLo = 54;
  localparam int unsigned PteBitRsvdHi = 60;
  localparam int unsigned PteBitPbmtLo = 61;
  localparam int unsigned PteBitPbmtHi = 62;
  localparam int unsigned PteBitN = 63;

  // element port
  typedef struct packed {
    logic      active;
    va_t       va;
    elem_idx_t idx;
  } elem_lane_t;

  typedef struct packed {
    tag_t                      tag;
    logic                      store;
    logic                      fof;
    logic [1:0]                size;
    logic                      last;
    elem_lane_t [NumLanes-1:0] lane;
  } elem_req_t;

  // result port
  typedef struct packed {
    logic      valid;
    elem_idx_t idx;
    logic      squash;
    pa_t       pa;
    pgsize_e   psize;
    logic      straddle;
    pa_t       pa2;
    pgsize_e   psize2;
  } result_lane_t;

  typedef struct packed {
    tag_t                        tag;
    result_lane_t [NumLanes-1:0] lane;
  } result_t;

  // fault port
  typedef struct packed {
    tag_t      tag;
    outcome_e  outcome;
    cause_e    cause;
    va_t       tval;
    elem_idx_t idx;
  } fault_t;

  // context port
  typedef struct packed {
    satp_mode_e mode;
    asid_t      asid;
    ppn_t       root_ppn;
    priv_e      priv;
    logic       sum;
    logic       mxr;
  } ctx_t;

  // fence port
  typedef struct packed {
    logic  rs1_nz;
    va_t   va;
    logic  rs2_nz;
    asid_t asid;
  } fence_t;

  // walker memory port
  typedef struct packed {
    walk_tag_t tag;
    mem_op_e   op;
    pa_t       addr;
    pte_t      cmp;
    pte_t      swap;
  } mem_req_t;

  typedef struct packed {
    walk_tag_t tag;
    pte_t      data;
    logic      err;
  } mem_rsp_t;

  // translations
  typedef struct packed {
    ppn_t    ppn;
    pgsize_e psize;
    logic    r;
    logic    w;
    logic    x;
    logic    u;
    logic    g;
    logic    a;
    logic    d;
  } xlate_t;

  typedef enum logic [1:0] {
    ResOk          = 2'd0,
    ResPageFault   = 2'd1,
    ResAccessFault = 2'd2
  } res_kind_e;

  typedef struct packed {
    res_kind_e kind;
    logic      bare;
    xlate_t    x;
  } res_t;

  // generation context as held by the context control
  typedef struct packed {
    satp_mode_e mode;
    asid_t      asid;
    ppn_t       root_ppn;
    priv_e      priv;
    logic       sum;
    logic       mxr;
  } gen_ctx_t;

  // lookup path
  typedef struct packed {
    vpn_t    vpn;
    logic    gen;
    logic    store;
    sb_idx_t sb;
    slot_t   slot;
  } lookup_t;

  typedef struct packed {
    lookup_t lk;
    logic    hit;
    xlate_t  x;
  } vtlb_rsp_t;

  typedef struct packed {
    vpn_t   vpn;
    asid_t  asid;
    xlate_t x;
  } vtlb_fill_t;

  // scoreboard
  typedef struct packed {
    sb_idx_t sb;
    slot_t   slot;
    logic    pending;
    trk_t    trk;
    res_t    res;
  } slot_wr_t;

  typedef struct packed {
    trk_t res_trk;
    res_t res;
    logic store_ok;
  } resolve_t;

  typedef struct packed {
    logic      active;
    va_t       va;
    elem_idx_t idx;
    logic      part2;
    slot_t     slot1;
    slot_t     slot2;
    res_kind_e early;
  } sb_lane_t;

  typedef struct packed {
    tag_t                    tag;
    logic                    gen;
    logic                    store;
    logic                    fof;
    logic [1:0]              size;
    logic                    first;
    logic                    last;
    logic                    squash_all;
    logic                    flush;
    sb_lane_t [NumLanes-1:0] lane;
    logic [NumSlots-1:0]     slot_used;
    logic [NumSlots-1:0]     slot_init;
    res_t [NumSlots-1:0]     slot_res;
  } sb_alloc_t;

  // shared tlb
  typedef struct packed {
    vpn_t  vpn;
    asid_t asid;
    logic  match_ok;
    logic  store;
    trk_t  trk;
  } stlb_req_t;

  typedef struct packed {
    trk_t   trk;
    logic   hit;
    xlate_t x;
    logic   way_valid;
    way_t   way;
  } stlb_rsp_t;

  typedef struct packed {
    vpn_t   vpn;
    asid_t  asid;
    xlate_t x;
    logic   way_valid;
    way_t   way;
  } stlb_fill_t;

  // page walker
  typedef struct packed {
    trk_t trk;
    vpn_t vpn;
    logic gen;
  } walk_req_t;

  typedef struct packed {
    trk_t trk;
    res_t res;
  } walk_rsp_t;

  // fence command, as applied in the mark cycle
  typedef struct packed {
    logic  asid_valid;
    asid_t asid;
    logic  va_valid;
    vpn_t  vpn;
  } fence_cmd_t;

  // page size helpers
  function automatic vpn_t vpn_mask(pgsize_e psize);
    unique case (psize)
      PgSize64K:  vpn_mask = {{(VpnW - 4) {1'b1}}, 4'h0};
      PgSize2M:   vpn_mask = {{(VpnW - 9) {1'b1}}, 9'h0};
      PgSize1G:   vpn_mask = {{(VpnW - 18) {1'b1}}, 18'h0};
      PgSize512G: vpn_mask = {{(VpnW - 27) {1'b1}}, 27'h0};
      default:    vpn_mask = '1;
    endcase
  endfunction

  function automatic ppn_t xlate_ppn(xlate_t x, vpn_t vpn);
    ppn_t mask;
    mask = {{(PpnW - VpnW) {1'b1}}, vpn_mask(x.psize)};
    xlate_ppn = (x.ppn & mask) | (ppn_t'(vpn) & ~mask);
  endfunction

endpackage
