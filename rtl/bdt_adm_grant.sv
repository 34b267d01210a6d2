// ============================================================================
// bdt_adm_grant.sv : S2 atomic grant and modules in flight
// ============================================================================

`include "bdt_assert.svh"

module bdt_adm_grant
  import bdt_pkg::*;
#(
    parameter int unsigned NUM_MODULES = MaxModules,
    parameter int unsigned NUM_DOMAINS = MaxDomains,
    parameter int unsigned NUM_ENTRIES = MaxEntries,
    parameter floorplan_t  FLOORPLAN   = DefaultFloorplan
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic [NUM_DOMAINS-1:0][NUM_ENTRIES-1:0] candidate_i,
    input  logic [NUM_DOMAINS-1:0][NUM_ENTRIES-1:0] accept_i,
    input  logic [NUM_MODULES-1:0]                  active_i,
    input  logic [NUM_MODULES-1:0]                  frozen_i,
    input  dir_e [NUM_MODULES-1:0]                  dir_i,
    output logic [NUM_MODULES-1:0]                  grant_o,
    output logic [NUM_MODULES-1:0]                  grant_on_o,
    output logic [NUM_MODULES-1:0]                  in_flight_o,
    output logic                                    busy_o
);

  // ==========================================================================
  // Direction register
  // ==========================================================================

  // Loaded every cycle with the direction of the request S1 sees; it only
  // matters for a module that every enabled domain accepted in that cycle.
  dir_e [NUM_MODULES-1:0] dir_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_q <= {NUM_MODULES{DirOff}};
    end else begin
      dir_q <= dir_i;
    end
  end

  // ==========================================================================
  // In flight and grant
  // ==========================================================================

  logic [NUM_MODULES-1:0] missing;
  logic [NUM_MODULES-1:0] in_flight;
  logic [NUM_MODULES-1:0] grant;

  always_comb begin
    missing = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (FLOORPLAN[d][e].valid && int'(FLOORPLAN[d][e].module_id) < NUM_MODULES) begin
          missing[int'(FLOORPLAN[d][e].module_id)] |= candidate_i[d][e] && !accept_i[d][e];
        end
      end
    end
    in_flight = active_i & ~missing;
    grant     = in_flight & ~frozen_i;
  end

  logic [NUM_MODULES-1:0] grant_on;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      grant_on[m] = grant[m] && (dir_q[m] == DirOn);
    end
  end

  assign grant_on_o  = grant_on;
  assign grant_o     = grant;
  assign in_flight_o = in_flight;
  assign busy_o      = |accept_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BDT_ASSERT(NoGrantWhenFrozen, (grant & frozen_i) == '0)
  `BDT_ASSERT(GrantOnlyInFlight, (grant & ~in_flight) == '0)
  `BDT_ASSERT(GrantOnImpliesGrant, (grant_on & ~grant) == '0)
  `BDT_ASSERT(BusyWhenInFlight, in_flight == '0 || busy_o)

endmodule
