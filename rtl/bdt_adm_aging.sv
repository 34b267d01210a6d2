// ============================================================================
// bdt_adm_aging.sv : request ages, eligibility and urgency
// ============================================================================

`include "bdt_assert.svh"

module bdt_adm_aging
  import bdt_pkg::*;
#(
    parameter int unsigned NUM_MODULES = MaxModules,
    parameter int unsigned NUM_DOMAINS = MaxDomains,
    parameter int unsigned NUM_ENTRIES = MaxEntries,
    parameter floorplan_t  FLOORPLAN   = DefaultFloorplan
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic     [NUM_DOMAINS-1:0][NUM_ENTRIES-1:0] candidate_i,
    input  age_t                                        threshold_i,
    input  request_t [NUM_MODULES-1:0]                  req_i,
    input  logic     [NUM_MODULES-1:0]                  in_flight_i,
    input  logic     [NUM_MODULES-1:0]                  active_i,
    input  logic     [NUM_MODULES-1:0]                  frozen_i,
    output logic     [NUM_MODULES-1:0]                  urgent_o
);

  localparam age_t AgeMax = '1;

  // ==========================================================================
  // Ages
  // ==========================================================================

  // age_next_q holds the age a request will have if it is still registered
  // with the same direction, so no incrementer sits before the comparisons.
  request_t [NUM_MODULES-1:0] prev_req_q;
  age_t [NUM_MODULES-1:0] age_next_q, age_next_d;
  age_t [NUM_MODULES-1:0] age;
  logic [NUM_MODULES-1:0] held;
  logic [NUM_MODULES-1:0] eligible;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      held[m] = req_i[m].valid && prev_req_q[m].valid && (prev_req_q[m].dir == req_i[m].dir);
      age[m] = held[m] ? age_next_q[m] : '0;
      age_next_d[m] = !held[m] ? age_t'(1) : (age_next_q[m] == AgeMax) ? AgeMax : age_next_q[m] + 1'b1;
      eligible[m]   = req_i[m].valid && (age[m] >= threshold_i) && !in_flight_i[m] && !frozen_i[m]
                   && active_i[m];
    end
  end

  // ==========================================================================
  // Urgent candidates
  // ==========================================================================

  // first[d][e]: the entry's module is the oldest eligible request of the
  // domain, ties going to the smaller module number.
  logic [NUM_DOMAINS-1:0][NUM_ENTRIES-1:0] first;
  logic [NUM_MODULES-1:0]                  passed_over;
  logic [NUM_MODULES-1:0]                  urgent_d;
  logic [NUM_MODULES-1:0]                  urgent_q;

  always_comb begin
    int unsigned m;
    int unsigned n;
    logic        contender;
    logic        older;
    m           = 0;
    n           = 0;
    contender   = 1'b0;
    older       = 1'b0;
    first       = '0;
    passed_over = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (FLOORPLAN[d][e].valid && int'(FLOORPLAN[d][e].module_id) < NUM_MODULES) begin
          m           = int'(FLOORPLAN[d][e].module_id);
          first[d][e] = candidate_i[d][e] && eligible[m];
          for (int unsigned f = 0; f < NUM_ENTRIES; f++) begin
            if (f != e && FLOORPLAN[d][f].valid && int'(FLOORPLAN[d][f].module_id) < NUM_MODULES)
            begin
              n         = int'(FLOORPLAN[d][f].module_id);
              contender = candidate_i[d][f] && eligible[n];
              older     = (age[n] > age[m]) || (age[n] == age[m] && n < m);
              first[d][e] &= !(contender && older);
            end
          end
          passed_over[m] |= candidate_i[d][e] && !first[d][e];
        end
      end
    end
    urgent_d = active_i & ~passed_over;
  end

  // ==========================================================================
  // State
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_req_q <= '0;
      age_next_q <= '0;
      urgent_q   <= '0;
    end else begin
      prev_req_q <= req_i;
      age_next_q <= age_next_d;
      urgent_q   <= urgent_d;
    end
  end

  assign urgent_o = urgent_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BDT_ASSERT(UrgentWasEligible, (urgent_d & ~eligible) == '0)
  `BDT_ASSERT(AgeZeroOnNewRequest, held != '0 || age == '0)

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : gen_domain_check
    `BDT_ASSERT(OneCandidatePerDomain, $onehot0(first[d]))
  end

endmodule
