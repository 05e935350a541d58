package cvt_lsu_pkg;

  import cvt_pkg::*;

  // configuration
  typedef struct packed {
    int unsigned load_ids;
    int unsigned index_regs;
    int unsigned rsp_lines;
    int unsigned coalesce;
  } cvt_lsu_cfg_t;

  localparam cvt_lsu_cfg_t LsuDefaultCfg = '{
      load_ids: 32,
      index_regs: 4,
      rsp_lines: 8,
      coalesce: 8
  };

  // fixed widths; a smaller configuration uses the low part of each field
  localparam int unsigned LsuSlots = NumTags;
  localparam int unsigned VlenBits = 512;
  localparam int unsigned VlenBytes = VlenBits / 8;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineOffW = 6;
  localparam int unsigned LineAddrW = PaW - LineOffW;
  localparam int unsigned GroupRegs = 8;
  localparam int unsigned RegIdxW = 3;
  localparam int unsigned NumBanks = GroupRegs;
  localparam int unsigned EvlW = 10;
  localparam int unsigned MaxLids = 32;
  localparam int unsigned LidW = 5;
  localparam int unsigned MaxParts = 8;
  // memory issue counts the response buffer credits in five bits
  localparam int unsigned MaxRspLines = 31;
  localparam int unsigned GrpOffW = 11;
  localparam int unsigned PmpCountW = 7;
  localparam int unsigned LsuCauseW = 4;

  typedef logic [LineAddrW-1:0] line_t;
  typedef logic [VlenBits-1:0] vreg_t;
  typedef logic [VlenBytes-1:0] vreg_be_t;
  typedef logic [LineBytes*8-1:0] line_data_t;
  typedef logic [LineBytes-1:0] line_be_t;
  typedef logic [RegIdxW-1:0] reg_idx_t;
  typedef logic [GroupRegs-1:0] rows_t;
  typedef logic [EvlW-1:0] evl_t;
  typedef logic [LidW-1:0] lid_t;
  typedef logic signed [GrpOffW-1:0] grp_off_t;
  typedef logic [LsuSlots-1:0] tag_mask_t;

  // instruction forms
  typedef enum logic [1:0] {
    FormUnit     = 2'd0,
    FormStrided  = 2'd1,
    FormIdxUnord = 2'd2,
    FormIdxOrd   = 2'd3
  } lsu_form_e;

  // exception causes raised by the block
  typedef enum logic [LsuCauseW-1:0] {
    LsuCauseNone            = 4'd0,
    LsuCauseLoadMisaligned  = 4'd4,
    LsuCauseLoadAccess      = 4'd5,
    LsuCauseStoreMisaligned = 4'd6,
    LsuCauseStoreAccess     = 4'd7,
    LsuCauseLoadPage        = 4'd13,
    LsuCauseStorePage       = 4'd15
  } lsu_cause_e;

  // operand kinds
  typedef enum logic [1:0] {
    OpMask  = 2'd0,
    OpIndex = 2'd1,
    OpData  = 2'd2
  } lsu_op_kind_e;

  // instruction port; widths are log2 of bytes, counts are log2 of registers
  typedef struct packed {
    lsu_form_e  form;
    logic       store;
    logic       fof;
    logic [2:0] nf;
    logic [1:0] eew;
    logic [1:0] idx_eew;
    logic [1:0] emul;
    logic [1:0] idx_emul;
    logic       masked;
    evl_t       evl;
    elem_idx_t  vstart;
    va_t        base;
    va_t        stride;
  } lsu_instr_t;

  // completion port
  typedef struct packed {
    tag_t       tag;
    outcome_e   outcome;
    lsu_cause_e cause;
    va_t        tval;
    elem_idx_t  idx;
  } lsu_cpl_t;

  // operand request and data ports
  typedef struct packed {
    tag_t         tag;
    lsu_op_kind_e kind;
    reg_idx_t     vreg;
  } lsu_opreq_t;

  typedef struct packed {vreg_t data;} lsu_opdata_t;

  // register write port
  typedef struct packed {
    tag_t     tag;
    reg_idx_t vreg;
    vreg_t    data;
    vreg_be_t be;
  } lsu_rfwr_t;

  // data cache port
  typedef struct packed {
    logic       store;
    line_t      line;
    line_be_t   be;
    line_data_t data;
    lid_t       lid;
  } lsu_mem_req_t;

  typedef struct packed {
    lid_t       lid;
    line_data_t data;
    logic       err;
  } lsu_mem_rsp_t;

  // pmp check port
  typedef struct packed {
    pa_t                  pa;
    logic [PmpCountW-1:0] count;
    logic                 store;
  } lsu_pmp_req_t;

  // slot state, as held by the instruction queue
  typedef struct packed {
    logic      valid;
    logic      committed;
    logic      killed;
    logic      fault;
    elem_idx_t fault_k;
    logic      stop;
  } lsu_slot_t;

  // a fault found inside the block
  typedef struct packed {
    tag_t       slot;
    elem_idx_t  k;
    lsu_cause_e cause;
    logic       part2;
    logic       tval_valid;
    va_t        tval;
  } lsu_fault_t;

  // index registers on their way to the address generator
  typedef struct packed {
    tag_t    slot;
    reg_idx_t vreg;
    vreg_t    data;
  } lsu_index_t;

  // memory requests between issue, the store path and the load path
  typedef enum logic [1:0] {
    ReqLine = 2'd0,
    ReqSeg  = 2'd1,
    ReqElem = 2'd2
  } lsu_req_kind_e;

  typedef struct packed {
    logic                valid;
    logic [LineOffW-1:0] off;
    logic [2:0]          skip;
    elem_idx_t           seg;
    logic [2:0]          field;
    elem_idx_t           k;
  } lsu_part_t;

  typedef struct packed {
    tag_t                     slot;
    logic                     store;
    lsu_req_kind_e            kind;
    line_t                    line;
    line_be_t                 be;
    rows_t                    rows;
    grp_off_t                 grp_off;
    lsu_part_t [MaxParts-1:0] part;
    elem_idx_t                first_k;
    logic                     first_part2;
    lid_t                     lid;
  } lsu_req_t;

  // reciprocals for dividing a field index by the field count
  localparam int unsigned RecipW = 12;
  localparam int unsigned RecipShift = 12;

  // Segment of a field index. Division by 3, 5, 6 and 7 is done as shift-adds of the
  // reciprocals 1366, 820, 683 and 586 over 4096, which are exact for every field
  // index below 512, and the powers of two are plain shifts.
  function automatic elem_idx_t field_seg(elem_idx_t k, logic [2:0] nf);
    logic [ElemIdxW+RecipW-1:0] wide;
    logic [ElemIdxW+RecipW-1:0] scaled;
    wide = (ElemIdxW + RecipW)'(k);
    case (nf)
      3'd2:
      scaled = (wide << 10) + (wide << 8) + (wide << 6) + (wide << 4) + (wide << 2) + (wide << 1);
      3'd4: scaled = (wide << 9) + (wide << 8) + (wide << 5) + (wide << 4) + (wide << 2);
      3'd5: scaled = (wide << 9) + (wide << 7) + (wide << 5) + (wide << 3) + (wide << 1) + wide;
      default: scaled = (wide << 9) + (wide << 6) + (wide << 3) + (wide << 1);
    endcase
    case (nf)
      3'd0: field_seg = k;
      3'd1: field_seg = k >> 1;
      3'd3: field_seg = k >> 2;
      3'd7: field_seg = k >> 3;
      default: field_seg = elem_idx_t'(scaled >> RecipShift);
    endcase
  endfunction

  // address sums in two halves
  localparam int unsigned VaHalfW = VaW / 2;

  // The upper half is formed for both carries and picked by the lower half's carry.
  // Written as one sum, synthesis ripples it to fit its own layout estimate, which
  // then misses the sign-off clock by a few hundred picoseconds.
  function automatic va_t va_sum(va_t a, va_t b, logic carry);
    logic [  VaHalfW:0] low;
    logic [VaHalfW-1:0] high;
    logic [VaHalfW-1:0] high_carry;
    low        = {1'b0, a[VaHalfW-1:0]} + {1'b0, b[VaHalfW-1:0]} + (VaHalfW + 1)'(carry);
    high       = a[VaW-1:VaHalfW] + b[VaW-1:VaHalfW];
    high_carry = a[VaW-1:VaHalfW] + b[VaW-1:VaHalfW] + VaHalfW'(1);
    va_sum     = {low[VaHalfW] ? high_carry : high, low[VaHalfW-1:0]};
  endfunction

endpackage
