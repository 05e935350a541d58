module cvt_page_walker_check
  import cvt_pkg::*;
#(
    parameter cvt_cfg_t Cfg = CvtDefaultCfg
) (
    input  pte_t         pte_i,
    input  logic   [1:0] level_i,
    input  logic         global_i,
    input  priv_e        priv_i,
    input  logic         sum_i,
    input  logic         mxr_i,
    input  logic         grant_i,
    output logic         fault_o,
    output logic         next_o,
    output logic         update_o,
    output logic         update_dirty_o,
    output xlate_t       xlate_o
);

  logic valid;
  logic read;
  logic write;
  logic exec;
  logic user;
  logic global_bit;
  logic accessed;
  logic dirty;
  logic napot;
  logic leaf;
  ppn_t ppn;

  assign valid      = pte_i[PteBitV];
  assign read       = pte_i[PteBitR];
  assign write      = pte_i[PteBitW];
  assign exec       = pte_i[PteBitX];
  assign user       = pte_i[PteBitU];
  assign global_bit = pte_i[PteBitG];
  assign accessed   = pte_i[PteBitA];
  assign dirty      = pte_i[PteBitD];
  assign napot      = pte_i[PteBitN];
  assign ppn        = pte_i[PteBitPpnHi:PteBitPpnLo];
  assign leaf       = read || exec;

  // encodings reserved at any level
  logic reserved;
  assign reserved = !valid || (write && !read) || (|pte_i[PteBitRsvdHi:PteBitRsvdLo]) ||
                    (|pte_i[PteBitPbmtHi:PteBitPbmtLo]) || (napot && !Cfg.napot);

  // leaf and pointer checks
  logic misaligned;
  always_comb begin
    case (level_i)
      2'd1:    misaligned = |ppn[8:0];
      2'd2:    misaligned = |ppn[17:0];
      2'd3:    misaligned = |ppn[26:0];
      default: misaligned = 1'b0;
    endcase
  end

  logic napot_bad;
  logic pointer_bad;
  assign napot_bad = napot && (level_i != 2'd0 || ppn[3:0] != 4'b1000);
  assign pointer_bad = accessed || dirty || user || napot || level_i == 2'd0;

  assign fault_o = reserved || (leaf ? (misaligned || napot_bad) : pointer_bad);
  assign next_o = !fault_o && !leaf;

  // access checks for the a/d update
  logic user_ok;
  logic load_ok;
  logic store_ok;
  logic set_accessed;
  logic set_dirty;

  assign user_ok        = (priv_i == PrivU) ? user : (!user || sum_i);
  assign load_ok        = (read || (exec && mxr_i)) && user_ok;
  assign store_ok       = write && user_ok;
  assign set_dirty      = Cfg.hw_ad && grant_i && store_ok && !dirty;
  assign set_accessed   = Cfg.hw_ad && load_ok && !accessed;

  assign update_o       = !fault_o && leaf && (set_accessed || set_dirty);
  assign update_dirty_o = set_dirty;

  // leaf translation, with the napot bits of the ppn cleared
  always_comb begin
    xlate_o     = '0;
    xlate_o.ppn = ppn;
    case (level_i)
      2'd1: xlate_o.psize = PgSize2M;
      2'd2: xlate_o.psize = PgSize1G;
      2'd3: xlate_o.psize = PgSize512G;
      default: begin
        xlate_o.psize = napot ? PgSize64K : PgSize4K;
        if (napot) xlate_o.ppn[3:0] = 4'h0;
      end
    endcase
    xlate_o.r = read;
    xlate_o.w = write;
    xlate_o.x = exec;
    xlate_o.u = user;
    xlate_o.g = global_i || global_bit;
    xlate_o.a = accessed;
    xlate_o.d = dirty;
  end

endmodule
