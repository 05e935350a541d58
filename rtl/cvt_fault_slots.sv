module cvt_fault_slots
  import cvt_pkg::*;
#(
  parameter cvt_cfg_t Cfg = CvtDefaultCfg,
  localparam int unsigned Entries = Cfg.sb_entries,
  localparam int unsigned IdxW = $clog2(Entries)
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic      [ Entries-1:0] entry_valid_i,
  input  logic      [ Entries-1:0] entry_store_i,
  input  logic      [ Entries-1:0] entry_gen_i,
  input  logic                     tail_write_i,
  input  logic      [    IdxW-1:0] tail_idx_i,
  input  logic                     alloc_store_i,
  input  logic                     alloc_gen_i,
  input  logic      [NumSlots-1:0] alloc_init_i,
  input  res_t      [NumSlots-1:0] alloc_res_i,
  input  logic      [NumPorts-1:0] t2_valid_i,
  input  vtlb_rsp_t [NumPorts-1:0] t2_i,
  input  logic      [NumPorts-1:0] m_wr_valid_i,
  input  slot_wr_t  [NumPorts-1:0] m_wr_i,
  input  logic                     res_valid_i,
  input  resolve_t                 res_i,
  input  gen_ctx_t  [ NumGens-1:0] gen_ctx_i,
  input  logic      [    IdxW-1:0] head_idx_i,
  output logic      [NumSlots-1:0] head_pending_o,
  output logic      [NumSlots-1:0] head_resolved_o,
  output trk_t                     head_trk_o     [NumSlots],
  output res_kind_e                head_check_o   [NumSlots],
  output logic      [NumSlots-1:0] head_bare_o,
  output ppn_t                     head_ppn_o     [NumSlots],
  output pgsize_e                  head_psize_o   [NumSlots],
  output logic      [  MaxTrk-1:0] trk_pending_o
);

  // The release check is made when a slot is written and kept beside it. This
  // relies on a generation context never changing while an instruction bound
  // to it is active.
  typedef struct packed {
    trk_t      trk;
    res_kind_e check;
    logic      bare;
    ppn_t      ppn;
    pgsize_e   psize;
  } slot_data_t;

  typedef struct packed {
    logic       pending;
    logic       resolved;
    slot_data_t data;
  } slot_wr_data_t;

  function automatic res_kind_e release_check(res_t res, logic store, priv_e priv, logic sum,
                                              logic mxr);
    logic user_ok;
    logic access_ok;
    if (res.kind != ResOk) begin
      return res.kind;
    end
    if (res.bare) begin
      return ResOk;
    end
    if (res.x.u) begin
      user_ok = (priv == PrivU) || ((priv == PrivS) && sum);
    end else begin
      user_ok = priv != PrivU;
    end
    if (store) begin
      access_ok = res.x.w && res.x.d;
    end else begin
      access_ok = res.x.r || (res.x.x && mxr);
    end
    return (user_ok && access_ok && res.x.a) ? ResOk : ResPageFault;
  endfunction

  function automatic slot_wr_data_t resolved_slot(res_t res, logic store, priv_e priv, logic sum,
                                                  logic mxr);
    slot_wr_data_t slot;
    slot.pending = 1'b0;
    slot.resolved = 1'b1;
    slot.data.trk = '0;
    slot.data.check = release_check(res, store, priv, sum, mxr);
    slot.data.bare = res.bare;
    slot.data.ppn = res.x.ppn;
    slot.data.psize = res.x.psize;
    return slot;
  endfunction

  logic          [ Entries-1:0][NumSlots-1:0] pending_q;
  logic          [ Entries-1:0][NumSlots-1:0] resolved_q;
  slot_data_t    [ Entries-1:0][NumSlots-1:0] data_q;

  logic          [ Entries-1:0][NumSlots-1:0] pending_d;
  logic          [ Entries-1:0][NumSlots-1:0] resolved_d;
  slot_data_t    [ Entries-1:0][NumSlots-1:0] data_d;

  slot_wr_data_t [NumSlots-1:0]               alloc_slot;
  slot_wr_data_t [NumPorts-1:0]               t2_slot;
  slot_wr_data_t [NumPorts-1:0]               m_slot;
  slot_wr_data_t [         3:0]               bcast_slot;
  logic          [NumPorts-1:0]               t2_write;

  // write data per source
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      alloc_slot[s] = resolved_slot(
        alloc_res_i[s],
        alloc_store_i,
        gen_ctx_i[alloc_gen_i].priv,
        gen_ctx_i[alloc_gen_i].sum,
        gen_ctx_i[alloc_gen_i].mxr
      );
      if (!alloc_init_i[s]) begin
        alloc_slot[s].resolved = 1'b0;
      end
    end

    for (int p = 0; p < NumPorts; p++) begin
      res_t hit_res;
      hit_res = '{kind: ResOk, bare: 1'b0, x: t2_i[p].x};
      t2_write[p] = t2_valid_i[p] && t2_i[p].hit;
      t2_slot[p] = resolved_slot(
        hit_res,
        t2_i[p].lk.store,
        gen_ctx_i[t2_i[p].lk.gen].priv,
        gen_ctx_i[t2_i[p].lk.gen].sum,
        gen_ctx_i[t2_i[p].lk.gen].mxr
      );
    end

    for (int p = 0; p < NumPorts; p++) begin
      logic [IdxW-1:0] sb;
      sb = m_wr_i[p].sb[IdxW-1:0];
      m_slot[p] = resolved_slot(
        m_wr_i[p].res,
        entry_store_i[sb],
        gen_ctx_i[entry_gen_i[sb]].priv,
        gen_ctx_i[entry_gen_i[sb]].sum,
        gen_ctx_i[entry_gen_i[sb]].mxr
      );
      if (m_wr_i[p].pending) begin
        m_slot[p].pending  = 1'b1;
        m_slot[p].resolved = 1'b0;
        m_slot[p].data.trk = m_wr_i[p].trk;
      end
    end

    // broadcast data for each generation and access type
    for (int c = 0; c < 4; c++) begin
      bcast_slot[c] = resolved_slot(res_i.res, c[0], gen_ctx_i[c[1]].priv, gen_ctx_i[c[1]].sum,
                                    gen_ctx_i[c[1]].mxr);
    end
  end

  // slot next state
  always_comb begin
    pending_d = pending_q;
    resolved_d = resolved_q;
    data_d = data_q;
    for (int n = 0; n < Entries; n++) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (entry_valid_i[n]) begin
          if (res_valid_i && pending_q[n][s] && (data_q[n][s].trk == res_i.res_trk) &&
              (!entry_store_i[n] || res_i.store_ok)) begin
            pending_d[n][s] = 1'b0;
            resolved_d[n][s] = 1'b1;
            data_d[n][s] = bcast_slot[{entry_gen_i[n], entry_store_i[n]}].data;
          end
          for (int p = 0; p < NumPorts; p++) begin
            if (t2_write[p] && (t2_i[p].lk.sb == SbIdxW'(n)) && (t2_i[p].lk.slot == SlotW'(s))) begin
              pending_d[n][s] = 1'b0;
              resolved_d[n][s] = 1'b1;
              data_d[n][s] = t2_slot[p].data;
            end
          end
          for (int p = 0; p < NumPorts; p++) begin
            if (m_wr_valid_i[p] && (m_wr_i[p].sb == SbIdxW'(n)) && (m_wr_i[p].slot == SlotW'(s))) begin
              pending_d[n][s] = m_slot[p].pending;
              resolved_d[n][s] = m_slot[p].resolved;
              data_d[n][s] = m_slot[p].data;
            end
          end
        end
        if (tail_write_i && (tail_idx_i == IdxW'(n))) begin
          pending_d[n][s] = 1'b0;
          resolved_d[n][s] = alloc_slot[s].resolved;
          data_d[n][s] = alloc_slot[s].data;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= '0;
      resolved_q <= '0;
    end else begin
      pending_q  <= pending_d;
      resolved_q <= resolved_d;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= data_d;
  end

  // head entry
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      head_pending_o[s] = pending_q[head_idx_i][s];
      head_resolved_o[s] = resolved_q[head_idx_i][s];
      head_trk_o[s] = data_q[head_idx_i][s].trk;
      head_check_o[s] = data_q[head_idx_i][s].check;
      head_bare_o[s] = data_q[head_idx_i][s].bare;
      head_ppn_o[s] = data_q[head_idx_i][s].ppn;
      head_psize_o[s] = data_q[head_idx_i][s].psize;
    end
  end

  // pending report per tracker entry
  always_comb begin
    trk_pending_o = '0;
    for (int n = 0; n < Entries; n++) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (entry_valid_i[n] && pending_q[n][s]) begin
          trk_pending_o[data_q[n][s].trk] = 1'b1;
        end
      end
    end
  end

  // unused fields
  logic unused;

  always_comb begin
    unused = 1'b0;
    for (int g = 0; g < NumGens; g++) begin
      unused ^= ^{gen_ctx_i[g].mode, gen_ctx_i[g].asid, gen_ctx_i[g].root_ppn};
    end
    for (int p = 0; p < NumPorts; p++) begin
      unused ^= ^t2_i[p].lk.vpn;
    end
  end

`ifndef SYNTHESIS
  // disable iff on the asynchronous reset is not a synchronous use of it
  // verilator lint_off SYNCASYNCNET

  // an explicit write only lands on a slot that has not been written since allocation
  for (genvar p = 0; p < NumPorts; p++) begin : gen_wr_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        t2_write[p] && entry_valid_i[t2_i[p].lk.sb[IdxW-1:0]] |->
        !pending_q[t2_i[p].lk.sb[IdxW-1:0]][t2_i[p].lk.slot] &&
        !resolved_q[t2_i[p].lk.sb[IdxW-1:0]][t2_i[p].lk.slot]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        m_wr_valid_i[p] && entry_valid_i[m_wr_i[p].sb[IdxW-1:0]] |->
        !pending_q[m_wr_i[p].sb[IdxW-1:0]][m_wr_i[p].slot] &&
        !resolved_q[m_wr_i[p].sb[IdxW-1:0]][m_wr_i[p].slot]);
  end
  initial assert (Entries == 2 ** IdxW && Entries <= 2 ** SbIdxW);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
