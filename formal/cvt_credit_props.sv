module cvt_credit_props
  import cvt_pkg::*;
#(
    parameter cvt_cfg_t Cfg = CvtDefaultCfg,
    localparam int unsigned Entries = Cfg.trk_entries
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [ CreditW-1:0] frontend_credit,
    input logic [NumPorts-1:0] lookup_flight_t1,
    input logic [NumPorts-1:0] lookup_flight_t2,
    input logic [NumPorts-1:0] lookup_flight_m,
    input logic [ Entries-1:0] trk_valid,
    input logic [ CreditW-1:0] credit_ret
);

  localparam int unsigned SumW = CreditW + 3;

  // credits at the front end, in the lookup pipeline, in tracker entries and on their way back
  logic [SumW-1:0] held;

  always_comb begin
    held = SumW'(frontend_credit) + SumW'(credit_ret);
    for (int unsigned p = 0; p < NumPorts; p++) begin
      held += SumW'(lookup_flight_t1[p]) + SumW'(lookup_flight_t2[p]) + SumW'(lookup_flight_m[p]);
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      held += SumW'(trk_valid[e]);
    end
  end

  credits_conserved_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held == SumW'(Entries))
  else $error("credits not conserved: %0d held against %0d tracker entries", held, Entries);

endmodule
