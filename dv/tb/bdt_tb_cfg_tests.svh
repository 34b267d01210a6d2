// ============================================================================
// bdt_tb_cfg_tests.svh : register, commit and telemetry tests
// ============================================================================

// Included inside module bdt_tb_top, after the droop tests.

// ============================================================================
// APB transfers
// ============================================================================

// Setup phase, then access phase; returns the response of the access phase.
task automatic apb_transfer(input bit write, input int unsigned address,
                            input logic [31:0] data, input logic [3:0] strobe,
                            output logic [31:0] read_data, output bit error);
  /*verilator no_inline_task*/
  apb_random   = 1'b0;
  apb_directed = 1'b1;
  apb_addr     = ApbAddrWidth'(address);
  apb_write    = write;
  apb_wdata    = data;
  apb_strobe   = strobe;
  apb_prot     = 3'($urandom_range(7, 0));
  apb_select   = 1'b1;
  apb_enable   = 1'b0;
  tick();
  apb_enable = 1'b1;
  tick();
  #1;
  read_data  = prdata_o;
  error      = pslverr_o;
  apb_select = 1'b0;
  apb_enable = 1'b0;
endtask

// Access phase in the next cycle with no setup phase of its own. The slave keeps
// no setup state, so a run of these is one transfer per cycle.
task automatic apb_access(input bit write, input int unsigned address,
                          input logic [31:0] data, input logic [3:0] strobe,
                          output logic [31:0] read_data, output bit error);
  /*verilator no_inline_task*/
  apb_random   = 1'b0;
  apb_directed = 1'b1;
  apb_addr     = ApbAddrWidth'(address);
  apb_write    = write;
  apb_wdata    = data;
  apb_strobe   = strobe;
  apb_prot     = 3'($urandom_range(7, 0));
  apb_select   = 1'b1;
  apb_enable   = 1'b1;
  tick();
  #1;
  read_data  = prdata_o;
  error      = pslverr_o;
  apb_select = 1'b0;
  apb_enable = 1'b0;
endtask

task automatic apb_read_word(input int unsigned address, output logic [31:0] value);
  /*verilator no_inline_task*/
  bit error;
  apb_transfer(1'b0, address, '0, 4'h0, value, error);
  if (error) fail($sformatf("read of %h ended with pslverr_o", address));
endtask

task automatic apb_write_word(input int unsigned address, input logic [31:0] value);
  /*verilator no_inline_task*/
  logic [31:0] unused;
  bit          error;
  apb_transfer(1'b1, address, value, 4'hF, unused, error);
  if (error) fail($sformatf("write of %h to %h ended with pslverr_o", value, address));
endtask

task automatic expect_read(input int unsigned address, input logic [31:0] expected,
                           input string what);
  /*verilator no_inline_task*/
  logic [31:0] value;
  apb_read_word(address, value);
  if (value !== expected) begin
    fail($sformatf("%s: read of %h returned %h, expected %h", what, address, value, expected));
  end
endtask

// ============================================================================
// Shadow sets
// ============================================================================

function automatic logic [31:0] module_reset_word(input int unsigned m);
  /*verilator no_inline_task*/
  module_cfg_t cfg;
  cfg = ResetConfig.module_cfg[m];
  return {8'd0, cfg.deglitch, cfg.settle, cfg.residency, cfg.idle_threshold};
endfunction

function automatic int unsigned shadow_address(input int unsigned d, input int unsigned offset);
  /*verilator no_inline_task*/
  return RegShadowBase + RegShadowStride * d + offset;
endfunction

localparam int unsigned ShadowWords = 9;

function automatic int unsigned shadow_offset(input int unsigned word);
  /*verilator no_inline_task*/
  return 4 * word;
endfunction

function automatic logic [31:0] domain_word(input domain_cfg_array_t cfg, input int unsigned d,
                                            input int unsigned offset);
  /*verilator no_inline_task*/
  return regs.shadow_word(cfg, d, offset);
endfunction

task automatic write_shadow(input domain_cfg_array_t cfg);
  /*verilator no_inline_task*/
  for (int unsigned d = 0; d < NumDomains; d++) begin
    for (int unsigned word = 0; word < ShadowWords; word++) begin
      apb_write_word(shadow_address(d, shadow_offset(word)),
                domain_word(cfg, d, shadow_offset(word)));
    end
  end
endtask

// Only the words that differ from the shadow set
task automatic write_shadow_changes(input domain_cfg_array_t cfg);
  /*verilator no_inline_task*/
  for (int unsigned d = 0; d < NumDomains; d++) begin
    for (int unsigned word = 0; word < ShadowWords; word++) begin
      if (domain_word(cfg, d, shadow_offset(word)) !== regs.shadow_word(regs.shadow, d,
                                                                         shadow_offset(word))) begin
        apb_write_word(shadow_address(d, shadow_offset(word)),
                       domain_word(cfg, d, shadow_offset(word)));
      end
    end
  end
endtask

// Every shadow word read back against a set
task automatic check_shadow(input domain_cfg_array_t cfg, input string what);
  /*verilator no_inline_task*/
  for (int unsigned d = 0; d < NumDomains; d++) begin
    for (int unsigned word = 0; word < ShadowWords; word++) begin
      expect_read(shadow_address(d, shadow_offset(word)),
                  domain_word(cfg, d, shadow_offset(word)), what);
    end
  end
endtask

function automatic domain_cfg_array_t reset_domains();
  /*verilator no_inline_task*/
  return regs.clean_domains(ResetConfig.domain);
endfunction

function automatic int unsigned enabled_count_in(input domain_cfg_array_t cfg,
                                                 input int unsigned m);
  /*verilator no_inline_task*/
  int unsigned count;
  count = 0;
  for (int unsigned d = 0; d < NumDomains; d++) begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (Floorplan[d][e].valid && int'(Floorplan[d][e].module_id) == m &&
          cfg[d].entry[e].enable) begin
        count++;
      end
    end
  end
  return count;
endfunction

// A valid set that differs from the reset set in every kind of field: reversed
// queue orders, heavier weights, tighter budgets, and shared modules of even
// number dropped from their last domain, which changes entry classes.
function automatic domain_cfg_array_t changed_domains();
  /*verilator no_inline_task*/
  domain_cfg_array_t cfg;
  int                last [MaxModules];
  int unsigned       module_id;
  cfg = reset_domains();
  for (int unsigned m = 0; m < MaxModules; m++) last[m] = -1;
  for (int unsigned d = 0; d < NumDomains; d++) begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (Floorplan[d][e].valid) last[Floorplan[d][e].module_id] = d;
    end
  end
  for (int unsigned d = 0; d < NumDomains; d++) begin
    for (int unsigned p = 0; p < NumEntries; p++) cfg[d].order[p] = entry_id_t'(NumEntries - 1 - p);
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (!regs.entry_holds_module(d, e)) continue;
      module_id = int'(Floorplan[d][e].module_id);
      cfg[d].entry[e].weight = weight_t'((int'(cfg[d].entry[e].weight) + 2 > 14) ? 14 :
                                         int'(cfg[d].entry[e].weight) + 2);
      if (module_id % 2 == 0 && last[module_id] == int'(d) &&
          enabled_count_in(reset_domains(), module_id) > 1) begin
        cfg[d].entry[e].enable = 1'b0;
      end
    end
    cfg[d].normal   = '{up: 8'd14, down: 8'd14, window_up: 10'd28, window_down: 10'd28};
    cfg[d].fallback = '{up: 8'd14, down: 8'd14, window_up: 10'd28, window_down: 10'd28};
  end
  return cfg;
endfunction

// ============================================================================
// Commit
// ============================================================================

// Requests a commit and follows it to its end with a status read in every
// cycle. Checks BUSY from c + 1 through the decision or swap cycle and HOLD from
// r + 1 through the swap cycle (Section on the commit).
task automatic commit_and_follow(output longint request, output longint decision,
                                 output longint swap, output bit accepted);
  /*verilator no_inline_task*/
  logic [31:0] value;
  bit          error;
  longint      decided_at;
  apb_access(1'b1, RegCtrl, 32'h1, 4'h1, value, error);
  if (error) fail("commit request ended with pslverr_o");
  request    = cycle;
  decision   = -1;
  swap       = -1;
  accepted   = 1'b0;
  decided_at = request + NumDomains + 2;
  forever begin
    apb_access(1'b0, RegStatus, '0, '0, value, error);
    if (regs.decided && regs.decision_cycle == cycle) begin
      decision = cycle;
      if (cycle != decided_at) begin
        fail($sformatf("commit requested in %0d decided in %0d, expected %0d", request, cycle,
                       decided_at));
      end
    end
    if (cycle <= decided_at && value[1:0] !== 2'b01) begin
      fail($sformatf("STATUS read %b in cycle %0d of a commit requested in %0d, expected busy without hold",
                     value[1:0], cycle, request));
    end
    if (regs.rejected && cycle == decided_at) begin
      accepted = 1'b0;
      apb_access(1'b0, RegStatus, '0, '0, value, error);
      if (value[1:0] !== 2'b00) fail("STATUS still busy after a rejection");
      return;
    end
    if (cycle > decided_at) begin
      if (value[1:0] !== 2'b11) begin
        fail($sformatf("STATUS read %b in held cycle %0d (decision %0d)", value[1:0], cycle,
                       decided_at));
      end
      if (regs.swapped) begin
        swap     = cycle;
        accepted = 1'b1;
        if (swap != decided_at + 1 && swap != decided_at + 2) begin
          fail($sformatf("swap in %0d, decision in %0d", swap, decided_at));
        end
        apb_access(1'b0, RegStatus, '0, '0, value, error);
        if (value[1:0] !== 2'b00) fail("STATUS still busy or held after the swap");
        return;
      end
    end
    if (cycle > decided_at + 4) fail("commit neither rejected nor swapped");
  end
endtask

function automatic logic [31:0] result_word(input int unsigned code, input int unsigned d,
                                            input int unsigned entry, input int unsigned m);
  /*verilator no_inline_task*/
  return {10'd0, 6'(m), 4'd0, 4'(entry), 4'(d), 4'(code)};
endfunction

// ============================================================================
// cfg_o5_commit_pending
// ============================================================================

// Pending transitions survive a commit and are each granted once under the new
// set; budgets are charged against the set that accepted each step.
task automatic o5_round(input domain_cfg_array_t next, input bit wake, input string label);
  /*verilator no_inline_task*/
  longint      request;
  longint      decision;
  longint      swap;
  bit          accepted;
  bit          pending   [MaxModules];
  int unsigned edges     [MaxModules];
  int          row       [MaxModules];
  int unsigned position  [MaxModules];
  int unsigned full      [MaxModules];
  int unsigned at_swap   [MaxModules];
  int unsigned pending_count;
  int unsigned late;
  longint      start;

  write_shadow(next);

  // Every module asks for the same direction; the commit is requested while the
  // first requests register, so the hold and the swap fall among them.
  for (int unsigned m = 0; m < NumModules; m++) set_access(m, wake);
  ticks(3);
  commit_and_follow(request, decision, swap, accepted);
  if (!accepted) fail($sformatf("o5 %s: commit rejected with %h", label, regs.result));

  // A progressive module steps one sub-entry per grant, so its steps are
  // counted on its row of sub_clk_en_o.
  pending_count = 0;
  for (int unsigned m = 0; m < NumModules; m++) begin
    pending[m] = (monitor.open_record[m] >= 0);
    edges[m]   = 0;
    row[m]     = monitor.prog_row[m];
    full[m]    = 1;
    position[m] = clk_en_o[m];
    if (row[m] >= 0) begin
      full[m]     = monitor.prog_count[m];
      position[m] = sub_clocks_on(row[m]);
    end
    at_swap[m] = position[m];
    if (pending[m]) pending_count++;
  end
  $display("  o5 %s: commit requested %0d, decided %0d, swapped %0d, %0d requests pending at the swap",
           label, request, decision, swap, pending_count);
  if (pending_count < 8) fail($sformatf("o5 %s: only %0d requests pending at the swap", label,
                                        pending_count));

  // Every request pending at the swap switches its clock exactly once, after s + 2
  start = cycle;
  late  = 0;
  while (cycle < start + 600) begin
    tick();
    for (int unsigned m = 0; m < NumModules; m++) begin
      if (row[m] >= 0 ? (sub_clocks_on(row[m]) != position[m]) :
                        (clk_en_o[m] !== history_clk_en[1][m])) begin
        edges[m]++;
        if (pending[m] && cycle > swap + 2) late++;
        if (pending[m] && cycle <= swap + 2) begin
          fail($sformatf("o5 %s: module %0d pending at the swap stepped in %0d, before the new set could accept it",
                         label, m, cycle));
        end
      end
      if (row[m] >= 0) position[m] = sub_clocks_on(row[m]);
    end
  end
  for (int unsigned m = 0; m < NumModules; m++) begin
    if (row[m] >= 0) begin
      if (pending[m] && edges[m] != (wake ? full[m] - at_swap[m] : at_swap[m])) begin
        fail($sformatf("o5 %s: progressive module %0d stepped %0d times after the swap", label, m,
                       edges[m]));
      end
      continue;
    end
    if (pending[m] && edges[m] != 1) begin
      fail($sformatf("o5 %s: module %0d pending at the swap changed its clock %0d times", label, m,
                     edges[m]));
    end
    if (clk_en_o[m] !== wake && !(model.flagged(m))) begin
      fail($sformatf("o5 %s: module %0d clock is %b after the round", label, m, clk_en_o[m]));
    end
  end
  if (late == 0) fail($sformatf("o5 %s: no pending request was granted under the new set", label));
  $display("  o5 %s: %0d pending requests granted under the new set", label, late);

  expect_read(RegCommitResult, result_word(1, 0, 0, 0), "o5 commit result");
  check_shadow(next, "o5 shadow after the swap");
  if (model.active_cfg.domain !== next) fail("o5: the model's active set is not the committed one");
endtask

task automatic test_cfg_o5_commit_pending();
  /*verilator no_inline_task*/
  cycle_limit = 20000;
  stop_random_traffic();
  reset_for(3);
  ticks(20);
  o5_round(changed_domains(), 1'b1, "wake");
  o5_round(reset_domains(), 1'b0, "park");
  expect_read(RegIrqStatus, 32'h1, "o5 IRQ_STATUS after two swaps");
  drain(4000);
  report_figures();
endtask

// ============================================================================
// cfg_l3_busy_refusal
// ============================================================================

// Shadow writes of every class in every cycle of a commit are refused, and the
// swapped set reads back as the validated one.
task automatic test_cfg_l3_busy_refusal();
  /*verilator no_inline_task*/
  domain_cfg_array_t next;
  domain_cfg_array_t prior;
  logic [31:0]       value;
  bit                error;
  longint            request;
  longint            decision;
  longint            swap;
  bit                accepted;
  int unsigned       word;
  int unsigned       refused;
  int unsigned       d;
  cycle_limit = 20000;
  stop_random_traffic();
  for (int unsigned m = 0; m < NumModules; m++) cores[m].set_random(40, 6, 0);
  reset_for(3);
  ticks(50);

  // Busy and hold in every cycle of a commit
  next = changed_domains();
  write_shadow(next);
  commit_and_follow(request, decision, swap, accepted);
  if (!accepted) fail("l3: valid set rejected");
  $display("  l3 first commit: requested %0d, decided %0d, swapped %0d", request, decision, swap);
  check_shadow(next, "l3 shadow after the first swap");

  // Shadow writes in every cycle from c + 1 to the swap, one word class after
  // another with random strobes; a commit request and a counter clear in the
  // middle are ignored and acted on respectively.
  prior = reset_domains();
  write_shadow(prior);
  apb_access(1'b1, RegCtrl, 32'h1, 4'h1, value, error);
  request = cycle;
  refused = 0;
  word    = 0;
  forever begin
    d = $urandom_range(NumDomains - 1, 0);
    if (cycle + 1 == request + 5) begin
      apb_access(1'b1, RegCtrl, 32'h3, 4'hF, value, error);
      if (error) fail("l3: CTRL write during a commit ended with pslverr_o");
      continue;
    end
    apb_access(1'b1, shadow_address(d, shadow_offset(word)), $urandom(),
               4'($urandom_range(15, 0)), value, error);
    if (regs.busy || regs.swapped || regs.rejected) begin
      if (!error) fail($sformatf("l3: shadow write of word %0d in cycle %0d of a commit was accepted",
                                 word, cycle));
      refused++;
    end else begin
      if (error) fail($sformatf("l3: shadow write in cycle %0d after the commit refused", cycle));
      break;
    end
    word = (word + 1) % ShadowWords;
    if (cycle > request + 40) fail("l3: commit did not end");
  end
  swap = regs.swap_cycle;
  $display("  l3 second commit: requested %0d, swapped %0d, %0d shadow writes refused", request,
           swap, refused);
  if (refused != swap - request - 1) begin
    fail($sformatf("l3: %0d writes refused from c + 1 to the swap in c + %0d", refused,
                   swap - request));
  end
  if (regs.commits_done != 2) fail("l3: the ignored commit request started a commit");
  if (model.active_cfg.domain !== regs.clean_domains(prior)) begin
    fail("l3: the active set after the swap is not the validated one");
  end

  // The write after the swap changed its word; put the validated set back and
  // read every word.
  write_shadow(prior);
  check_shadow(prior, "l3 shadow after the second swap");
  expect_read(RegCommitResult, result_word(1, 0, 0, 0), "l3 commit result");
  drain(4000);
  report_figures();
endtask

// ============================================================================
// Rejections
// ============================================================================

typedef enum int unsigned {
  RejectOrder,
  RejectNormal,
  RejectFallback,
  RejectNoDomain
} reject_kind_e;

// First entry of module m in the floorplan
function automatic void first_entry(input int unsigned m, output int unsigned domain,
                                    output int unsigned entry);
  /*verilator no_inline_task*/
  for (int unsigned d = 0; d < NumDomains; d++) begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (Floorplan[d][e].valid && int'(Floorplan[d][e].module_id) == m) begin
        domain = d;
        entry  = e;
        return;
      end
    end
  end
  domain = 0;
  entry  = 0;
endfunction

function automatic int unsigned module_entry(input int unsigned d, input int unsigned m);
  /*verilator no_inline_task*/
  for (int unsigned e = 0; e < NumEntries; e++) begin
    if (Floorplan[d][e].valid && int'(Floorplan[d][e].module_id) == m) return e;
  end
  return 0;
endfunction

// Builds a set with a failure of the given kind, a later failure of a lower
// priority, and the result the specification gives for it.
function automatic domain_cfg_array_t rejected_set(input reject_kind_e kind,
                                                   output logic [31:0] expected);
  /*verilator no_inline_task*/
  domain_cfg_array_t cfg;
  int unsigned       d;
  int unsigned       e;
  int unsigned       m;
  cfg = reset_domains();
  case (kind)
    RejectOrder: begin
      // Domain 6: position 3 repeats position 1. Domain 6 also has an entry
      // above its budgets and domain 9 an order value out of range.
      d = 6;
      cfg[d].order[3] = cfg[d].order[1];
      cfg[d].entry[0].weight = 5'd31;
      cfg[9].order[0] = entry_id_t'(NumEntries);
      expected = result_word(2, d, 3, 0);
    end
    RejectNormal: begin
      // Domain 5, entry 2 is above window_down only. Entry 0 fails the fallback
      // rule, which comes later, and domain 7 fails the order rule.
      d = 5;
      cfg[d].normal = '{up: 8'd31, down: 8'd31, window_up: 10'd40, window_down: 10'd20};
      cfg[d].entry[2].weight = 5'd21;
      cfg[d].entry[0].weight = 5'd13;
      cfg[7].order[1] = cfg[7].order[0];
      expected = result_word(3, d, 2, 0);
    end
    RejectFallback: begin
      // Domain 10, entries 4 and 6 above the fallback up budget of 12; entry 1 is
      // above it too but disabled. Domain 11 fails the order rule.
      d = 10;
      cfg[d].entry[4].weight = 5'd14;
      cfg[d].entry[6].weight = 5'd15;
      cfg[d].entry[1].weight = 5'd30;
      cfg[d].entry[1].enable = 1'b0;
      cfg[11].order[2] = entry_id_t'(15);
      expected = result_word(4, d, 4, 0);
    end
    default: begin
      // Modules 47 and 50 lose every entry; 47 is reported at its first entry.
      for (int unsigned dd = 0; dd < NumDomains; dd++) begin
        for (e = 0; e < NumEntries; e++) begin
          if (Floorplan[dd][e].valid && (Floorplan[dd][e].module_id == module_id_t'(47) ||
                                         Floorplan[dd][e].module_id == module_id_t'(50))) begin
            cfg[dd].entry[e].enable = 1'b0;
          end
        end
      end
      m = 47;
      first_entry(m, d, e);
      expected = result_word(5, d, e, m);
    end
  endcase
  return cfg;
endfunction

task automatic reject_case(input reject_kind_e kind);
  /*verilator no_inline_task*/
  domain_cfg_array_t bad;
  domain_cfg_array_t active_before;
  logic [31:0]       expected;
  logic [31:0]       value;
  bit                error;
  longint            request;
  cycle_limit = 20000;
  stop_random_traffic();
  for (int unsigned m = 0; m < NumModules; m++) cores[m].set_random(30, 6, 0);
  reset_for(3);
  ticks(40);

  bad = rejected_set(kind, expected);
  write_shadow(bad);
  active_before = model.active_cfg.domain;
  apb_write_word(RegIrqEnable, 32'h2);

  // COMMIT_RESULT in every cycle from c + 1: zero through r, the result from r + 1
  apb_access(1'b1, RegCtrl, 32'h1, 4'h1, value, error);
  request = cycle;
  while (cycle < request + NumDomains + 4) begin
    apb_access(1'b0, RegCommitResult, '0, '0, value, error);
    if (cycle <= request + NumDomains + 2) begin
      if (value !== '0) fail($sformatf("reject: COMMIT_RESULT %h in cycle c + %0d", value,
                                       cycle - request));
      if (irq_o !== 1'b0) fail("reject: irq_o before the decision");
    end else begin
      if (value !== expected) begin
        fail($sformatf("reject: COMMIT_RESULT %h in cycle c + %0d, expected %h", value,
                       cycle - request, expected));
      end
    end
  end
  if (irq_o !== 1'b1) fail("reject: irq_o low after the rejection with REJECTED enabled");
  $display("  rejected as expected with COMMIT_RESULT %h, visible from c + %0d", expected,
           NumDomains + 3);
  expect_read(RegStatus, 32'h0, "reject status");
  apb_read_word(RegIrqStatus, value);
  if (value[1:0] !== 2'b10) fail($sformatf("reject: IRQ_STATUS %h", value));
  if (model.active_cfg.domain !== active_before) fail("reject: the model changed its active set");

  // The active set stays in force under traffic, the shadow keeps what was written
  ticks(400);
  check_shadow(regs.clean_domains(bad), "reject shadow kept");
  apb_write_word(RegIrqStatus, 32'h2);
  ticks(1);
  if (irq_o !== 1'b0) fail("reject: irq_o high after REJECTED was cleared");

  // The repaired set commits
  write_shadow(reset_domains());
  apb_write_word(RegCtrl, 32'h1);
  ticks(NumDomains + 6);
  expect_read(RegCommitResult, result_word(1, 0, 0, 0), "reject repaired commit");
  drain(4000);
  report_figures();
endtask

task automatic test_cfg_reject_order();
  /*verilator no_inline_task*/
  reject_case(RejectOrder);
endtask

task automatic test_cfg_reject_weight_normal();
  /*verilator no_inline_task*/
  reject_case(RejectNormal);
endtask

task automatic test_cfg_reject_weight_fallback();
  /*verilator no_inline_task*/
  reject_case(RejectFallback);
endtask

task automatic test_cfg_reject_no_domain();
  /*verilator no_inline_task*/
  reject_case(RejectNoDomain);
endtask

// ============================================================================
// cfg_telemetry
// ============================================================================

// Counters under traffic, a droop and a commit, compared with the model on every
// read; the checks below add the rules that hold whatever the traffic.
task automatic test_cfg_telemetry();
  /*verilator no_inline_task*/
  logic [31:0] value;
  logic [31:0] last [MaxDomains][4];
  bit          error;
  longint      clear_cycle;
  longint unsigned denied_total;
  longint unsigned throttle_total;
  int unsigned ramp_total;
  domain_cfg_array_t next;
  cycle_limit = 30000;
  stop_random_traffic();
  for (int unsigned m = 0; m < NumModules; m++) begin
    cores[m].set_random(20, 4, 0);
    cores[m].gap_left = 0;
  end
  reset_for(3);
  for (int unsigned d = 0; d < NumDomains; d++) begin
    for (int unsigned k = 0; k < 4; k++) last[d][k] = '0;
  end

  // A read in the first cycles after reset sees zero
  apb_access(1'b0, RegTelemBase, '0, '0, value, error);
  if (value !== '0) fail("telemetry: DENIED of domain 0 not zero after reset");

  next = changed_domains();
  write_shadow(next);
  for (int unsigned round = 0; round < 6; round++) begin
    if (round == 1 && DROOP_EN) sensor_at(3, SensorLevel, LightCode);
    if (round == 3) begin
      sensors_healthy();
      apb_write_word(RegCtrl, 32'h1);
    end
    ticks(300);
    denied_total   = 0;
    throttle_total = 0;
    ramp_total     = 0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned k = 0; k < 4; k++) begin
        apb_read_word(RegTelemBase + RegTelemStride * d + 4 * k, value);
        if (value < last[d][k]) begin
          fail($sformatf("telemetry: counter %0d of domain %0d fell from %0d to %0d without a clear",
                         k, d, last[d][k], value));
        end
        if (k >= 2 && value > 32'(NumEntries * 31)) begin
          fail($sformatf("telemetry: ramp %0d of domain %0d is %0d", k, d, value));
        end
        last[d][k] = value;
      end
      denied_total   += last[d][0];
      throttle_total += last[d][1];
      ramp_total     += last[d][2] + last[d][3];
    end
    $display("  round %0d: denied %0d, throttle %0d, ramps %0d", round, denied_total,
             throttle_total, ramp_total);
  end
  if (denied_total == 0 || ramp_total == 0) fail("telemetry: no denied entry or no step counted");
  if (DROOP_EN && last[3][1] == 0) fail("telemetry: no throttle cycle counted in domain 3");
  if (!DROOP_EN && throttle_total != 0) fail("telemetry: throttle counted without the droop loop");
  if (regs.commits_done != 1) fail("telemetry: the commit did not swap");

  // Clear in a: zero in a + 1, when the events of a are not yet taken in
  apb_access(1'b1, RegCtrl, 32'h2, 4'h1, value, error);
  clear_cycle = cycle;
  for (int unsigned k = 0; k < 4; k++) begin
    apb_access(1'b0, RegTelemBase + RegTelemStride * 4 + 4 * k, '0, '0, value, error);
    if (cycle == clear_cycle + 1 && value !== '0) begin
      fail($sformatf("telemetry: counter %0d of domain 4 reads %0d in the cycle after the clear", k,
                     value));
    end
  end
  ticks(200);
  denied_total = 0;
  for (int unsigned d = 0; d < NumDomains; d++) begin
    apb_read_word(RegTelemBase + RegTelemStride * d, value);
    denied_total += value;
  end
  $display("  denied entry-cycles in the 200 cycles after the clear: %0d", denied_total);
  drain(4000);
  report_figures();
endtask

// ============================================================================
// apb_map
// ============================================================================

// Every word of the address space read, written with no strobe, and written in
// full where it is unmapped or read-only; expected responses come from the
// register model, and the values below from the register tables.
// EFFECTIVE word of a row after reset: the count, weights and enables of the
// row in RESET_CONFIG, slot by slot in ascending domain number; zero for an
// unused row and without the sequencer
function automatic logic [31:0] effective_reset_word(input int unsigned row);
  /*verilator no_inline_task*/
  logic [31:0] value;
  int unsigned slot;
  int unsigned m;
  value = '0;
  if (!PROGRESSIVE_EN || row >= NumProgressive) return value;
  if (ProgressiveMap[row].sub_count == '0) return value;
  m = int'(ProgressiveMap[row].module_id);
  if (m >= NumModules) return value;
  slot = 0;
  for (int unsigned d = 0; d < NumDomains; d++) begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (Floorplan[d][e].valid && int'(Floorplan[d][e].module_id) == m && slot < 4) begin
        value[5*slot+:5] = ResetConfig.domain[d].entry[e].weight;
        value[24+slot]   = ResetConfig.domain[d].entry[e].enable;
        slot++;
      end
    end
  end
  value[23:20] = ResetConfig.sub_count[row];
  return value;
endfunction

task automatic test_apb_map();
  /*verilator no_inline_task*/
  logic [31:0] value;
  bit          error;
  reg_decode_t where;
  int unsigned errors_seen;
  logic [31:0] id;
  cycle_limit = 30000;
  stop_random_traffic();
  reset_for(3);

  // Magic 0xBD and release 1.0 above the domain count and the build options
  id = {8'hBD, 4'd1, 4'd0, 8'(NumDomains), 5'd0, DROOP_EN, PROGRESSIVE_EN, PREEMPT_EN};
  expect_read(RegId, id, "ID");
  expect_read(RegId | 3, id, "ID with address bits 1 and 0 set");
  apb_transfer(1'b1, RegId, 32'hFFFF_FFFF, 4'hF, value, error);
  if (!error) fail("write to ID completed without pslverr_o");
  apb_transfer(1'b1, RegId, 32'h0, 4'h0, value, error);
  if (!error) fail("write with no strobe to ID completed without pslverr_o");
  expect_read(RegCtrl, 32'h0, "CTRL reads as zero");
  expect_read(RegSensorThresh, DROOP_EN ? 32'h0008_6880 : 32'h0, "SENSOR_THRESHOLD");
  expect_read(RegSensorRange, DROOP_EN ? 32'h0000_F010 : 32'h0, "SENSOR_RANGE");
  expect_read(RegSensorRun, DROOP_EN ? 32'h0000_0803 : 32'h0, "SENSOR_RUN");
  expect_read(RegAging, 32'd16, "AGING");
  expect_read(RegMonitor, 32'h0080_0004, "MONITOR");
  for (int unsigned row = 0; row < 8; row++) begin
    expect_read(RegEffective0 + 4 * row, effective_reset_word(row),
                $sformatf("EFFECTIVE%0d", row));
    apb_transfer(1'b1, RegEffective0 + 4 * row, 32'hFFFF_FFFF, 4'hF, value, error);
    if (!error) fail($sformatf("write to EFFECTIVE%0d completed without pslverr_o", row));
  end
  expect_read(RegModuleBase, module_reset_word(0), "MODULE_CFG of module 0");
  expect_read(shadow_address(0, ShadowBudget),
              {16'd0, 8'(ResetConfig.domain[0].normal.down), 8'(ResetConfig.domain[0].normal.up)},
              "BUDGET of domain 0");
  apb_transfer(1'b1, RegSensorKind0 + 4, 32'hFFFF_FFFF, 4'hF, value, error);
  if (!error) fail("write to SENSOR_KIND1 completed without pslverr_o");

  // Removed units: their registers read zero and keep nothing
  if (!DROOP_EN) begin
    apb_write_word(RegSensorThresh, 32'h00FF_FFFF);
    expect_read(RegSensorThresh, 32'h0, "SENSOR_THRESHOLD of a removed droop loop");
    apb_write_word(RegSensorFault, 32'hFFFF);
  end
  if (!PREEMPT_EN) begin
    apb_write_word(RegHintFlag0, 32'hFFFF_FFFF);
    expect_read(RegHintFlag0, 32'h0, "HINT_FLAG0 of a removed preemptive path");
  end
  apb_write_word(RegIrqEnable, 32'hFFFF_FFFF);
  expect_read(RegIrqEnable, {27'd0, DROOP_EN, 1'b1, PREEMPT_EN, 2'b11}, "IRQ_ENABLE");
  apb_write_word(RegIrqEnable, 32'h0);

  errors_seen = 0;
  for (int unsigned word = 0; word < 1024; word++) begin
    where = regs.decode(ApbAddrWidth'(4 * word));
    apb_transfer(1'b0, 4 * word + $urandom_range(3, 0), '0, '0, value, error);
    if (error !== (where.access == RegUnmapped)) begin
      fail($sformatf("read of %h: pslverr_o %b", 4 * word, error));
    end
    apb_transfer(1'b1, 4 * word, $urandom(), 4'h0, value, error);
    if (error) errors_seen++;
    if (where.access == RegUnmapped || where.access == RegReadOnly) begin
      apb_transfer(1'b1, 4 * word + $urandom_range(3, 0), $urandom(), 4'hF, value, error);
      if (!error) fail($sformatf("write to %h completed without pslverr_o", 4 * word));
    end
  end
  $display("  1024 words read and written, %0d writes with no strobe refused", errors_seen);
  if (regs.commits_done != 0 || regs.busy) fail("apb_map: a transfer started a commit");
  drain(1000);
endtask

// ============================================================================
// apb_strobes_prot
// ============================================================================

// Writable registers with every strobe pattern; the field masks are those of the
// register tables. Every protection value gives the same result.
task automatic strobe_case(input int unsigned address, input logic [31:0] fields,
                           input logic [31:0] restore);
  /*verilator no_inline_task*/
  logic [31:0] prior;
  logic [31:0] data;
  logic [31:0] value;
  logic [31:0] expected;
  logic [31:0] mask;
  bit          error;
  for (int unsigned strobe = 0; strobe < 16; strobe++) begin
    apb_read_word(address, prior);
    data = $urandom();
    mask = lane_mask(4'(strobe));
    apb_transfer(1'b1, address, data, 4'(strobe), value, error);
    if (error) fail($sformatf("strobe write to %h ended with pslverr_o", address));
    expected = ((prior & ~mask) | (data & mask)) & fields;
    expect_read(address, expected, $sformatf("strobes %b", 4'(strobe)));
  end
  apb_write_word(address, restore);
endtask

task automatic test_apb_strobes_prot();
  /*verilator no_inline_task*/
  logic [31:0] value;
  logic [31:0] first;
  bit          error;
  bit          first_error;
  logic [31:0] entry_fields;
  int unsigned d;
  cycle_limit = 30000;
  stop_random_traffic();
  reset_for(3);

  strobe_case(RegIrqEnable, {27'd0, DROOP_EN, 1'b1, PREEMPT_EN, 2'b11}, 32'h0);
  strobe_case(RegAging, 32'h0000_00FF, 32'd16);
  strobe_case(RegMonitor, 32'h00FF_000F, 32'h0080_0004);
  if (DROOP_EN) begin
    strobe_case(RegSensorThresh, 32'h00FF_FFFF, 32'h0008_6880);
    strobe_case(RegSensorRange, 32'h0000_FFFF, 32'h0000_F010);
    strobe_case(RegSensorRun, 32'h0000_FF07, 32'h0000_0803);
    strobe_case(RegSensorStuck, 32'h0000_0FFF, 32'd64);
    strobe_case(RegSensorMiss, 32'h0000_0FFF, 32'd64);
  end
  strobe_case(RegModuleBase + 4 * ModCrypto, 32'h00FF_FFFF, module_reset_word(ModCrypto));
  d = 4;
  strobe_case(shadow_address(d, ShadowOrder0), 32'hFFFF_FFFF,
              domain_word(reset_domains(), d, ShadowOrder0));
  strobe_case(shadow_address(d, ShadowOrder1), (NumEntries > 8) ? 32'h0000_FFFF : 32'h0,
              domain_word(reset_domains(), d, ShadowOrder1));
  for (int unsigned word = 0; word < 3; word++) begin
    entry_fields = '0;
    for (int unsigned k = 0; k < 4; k++) begin
      if (regs.entry_holds_module(d, 4 * word + k)) entry_fields[8*k+:8] = 8'h9F;
    end
    strobe_case(shadow_address(d, ShadowEntry0 + 4 * word), entry_fields,
                domain_word(reset_domains(), d, ShadowEntry0 + 4 * word));
  end
  strobe_case(shadow_address(d, ShadowBudget), 32'h0000_FFFF,
              domain_word(reset_domains(), d, ShadowBudget));
  strobe_case(shadow_address(d, ShadowWindow), 32'h03FF_03FF,
              domain_word(reset_domains(), d, ShadowWindow));
  strobe_case(shadow_address(d, ShadowFbBudget), 32'h0000_FFFF,
              domain_word(reset_domains(), d, ShadowFbBudget));
  strobe_case(shadow_address(d, ShadowFbWindow), 32'h03FF_03FF,
              domain_word(reset_domains(), d, ShadowFbWindow));

  // Protection: each of the eight values on a read-write, a read-only and an
  // unmapped word
  for (int unsigned prot = 0; prot < 8; prot++) begin
    apb_random   = 1'b0;
    apb_directed = 1'b1;
    apb_addr     = ApbAddrWidth'(RegAging);
    apb_write    = 1'b1;
    apb_wdata    = 32'(prot + 20);
    apb_strobe   = 4'hF;
    apb_prot     = 3'(prot);
    apb_select   = 1'b1;
    apb_enable   = 1'b0;
    tick();
    apb_enable = 1'b1;
    tick();
    #1;
    if (pslverr_o !== 1'b0) fail($sformatf("AGING write with pprot_i %0d ended with pslverr_o", prot));
    apb_select = 1'b0;
    apb_enable = 1'b0;
    expect_read(RegAging, 32'(prot + 20), $sformatf("AGING after a write with pprot_i %0d", prot));
    for (int unsigned target = 0; target < 2; target++) begin
      apb_addr   = ApbAddrWidth'((target == 0) ? RegId : 12'h034);
      apb_write  = 1'b0;
      apb_prot   = 3'(prot);
      apb_select = 1'b1;
      apb_enable = 1'b0;
      tick();
      apb_enable = 1'b1;
      tick();
      #1;
      value = prdata_o;
      error = pslverr_o;
      apb_select = 1'b0;
      apb_enable = 1'b0;
      if (prot == 0 && target == 0) begin
        first       = value;
        first_error = error;
      end
      if (target == 0 && (value !== first || error !== first_error)) begin
        fail($sformatf("ID read with pprot_i %0d differs from pprot_i 0", prot));
      end
      if (target == 1 && error !== 1'b1) fail($sformatf("unmapped read with pprot_i %0d", prot));
    end
  end
  apb_write_word(RegAging, 32'd16);
  if (regs.commits_done != 0) fail("apb_strobes_prot: a commit ran");
  drain(1000);
endtask

// ============================================================================
// apb_irq_flags
// ============================================================================

// Polls a register until a bit reads 1
task automatic wait_bit(input int unsigned address, input int unsigned bit_index,
                        input int unsigned limit, input string what);
  /*verilator no_inline_task*/
  logic [31:0] value;
  longint      start;
  start = cycle;
  forever begin
    apb_read_word(address, value);
    if (value[bit_index] === 1'b1) return;
    if (cycle - start > limit) fail($sformatf("%s: bit %0d of %h not set after %0d cycles", what,
                                              bit_index, address, limit));
  end
endtask

// A flag raised by its unit: IRQ_STATUS follows it, a clear of the status bit
// loses while the flag is set, and irq_o falls the cycle after the status clear.
task automatic flag_case(input int unsigned flag_address, input int unsigned flag_bit,
                         input int unsigned irq_bit, input string what);
  /*verilator no_inline_task*/
  logic [31:0] value;
  bit          error;
  longint      clear_cycle;
  wait_bit(flag_address, flag_bit, 400, what);
  wait_bit(RegIrqStatus, irq_bit, 4, what);
  if (irq_o !== 1'b0) fail($sformatf("%s: irq_o high with every enable clear", what));
  ticks(1);
  if (irq_o !== 1'b0) fail($sformatf("%s: irq_o high with every enable clear", what));

  // Enable in a: irq_o high in a + 1
  apb_access(1'b1, RegIrqEnable, 32'(1 << irq_bit), 4'h1, value, error);
  if (irq_o !== 1'b0) fail($sformatf("%s: irq_o high in the cycle of the enable write", what));
  tick();
  if (irq_o !== 1'b1) fail($sformatf("%s: irq_o low in the cycle after the enable", what));

  // Status clear while the flag is set: setting wins
  apb_write_word(RegIrqStatus, 32'(1 << irq_bit));
  apb_read_word(RegIrqStatus, value);
  if (value[irq_bit] !== 1'b1) fail($sformatf("%s: IRQ_STATUS bit cleared while the flag is set", what));

  // A clear without the strobe of the flag's byte lane changes nothing
  apb_access(1'b1, flag_address, 32'hFFFF_FFFF, ~(4'b0001 << (flag_bit / 8)), value, error);
  ticks(1);
  apb_access(1'b0, flag_address, '0, '0, value, error);
  if (value[flag_bit] !== 1'b1) fail($sformatf("%s: flag cleared by a write without its strobe", what));

  // Flag clear in a: still 1 in a + 1, 0 from a + 2
  apb_access(1'b1, flag_address, 32'(1) << flag_bit, 4'hF, value, error);
  clear_cycle = cycle;
  apb_access(1'b0, flag_address, '0, '0, value, error);
  if (value[flag_bit] !== 1'b1) fail($sformatf("%s: flag read 0 in the cycle after its clear", what));
  apb_access(1'b0, flag_address, '0, '0, value, error);
  if (value[flag_bit] !== 1'b0) fail($sformatf("%s: flag still set two cycles after its clear", what));

  // Status clear in a: irq_o falls in a + 1
  apb_access(1'b1, RegIrqStatus, 32'(1 << irq_bit), 4'h1, value, error);
  if (irq_o !== 1'b1) fail($sformatf("%s: irq_o low in the cycle of the status clear", what));
  tick();
  if (irq_o !== 1'b0) fail($sformatf("%s: irq_o high in the cycle after the status clear", what));
  apb_write_word(RegIrqEnable, 32'h0);
  $display("  %s: flag, status and irq_o as specified", what);
endtask

task automatic test_apb_irq_flags();
  /*verilator no_inline_task*/
  logic [31:0] value;
  bit          error;
  int unsigned hinted;
  int unsigned chatter;
  cycle_limit = 30000;
  stop_random_traffic();
  reset_for(3);
  ticks(10);

  // Commit done and rejected
  apb_write_word(RegCtrl, 32'h1);
  ticks(NumDomains + 6);
  expect_read(RegIrqStatus, 32'h1, "DONE after a commit");
  apb_write_word(shadow_address(1, ShadowOrder0), 32'h0);
  apb_write_word(RegCtrl, 32'h1);
  ticks(NumDomains + 6);
  expect_read(RegIrqStatus, 32'h3, "REJECTED after a bad commit");
  expect_read(RegCommitResult, result_word(2, 1, 1, 0), "COMMIT_RESULT of the bad order");
  apb_write_word(RegIrqEnable, 32'h3);
  ticks(1);
  if (irq_o !== 1'b1) fail("irq_o low with DONE and REJECTED enabled");
  apb_write_word(RegIrqStatus, 32'h1);
  ticks(1);
  if (irq_o !== 1'b1) fail("irq_o low with REJECTED still set");
  apb_access(1'b1, RegIrqEnable, 32'h0, 4'hF, value, error);
  tick();
  if (irq_o !== 1'b0) fail("irq_o high in the cycle after every enable was cleared");
  apb_write_word(RegIrqStatus, 32'h1F);
  write_shadow(reset_domains());

  // Chatter: a limit of 1 and one withdrawn demand on an OFF module. The
  // count stays at the limit through the clears of the flag.
  chatter = ModCrypto;
  apb_write_word(RegMonitor, 32'h0080_0001);
  set_access(chatter, 1'b1);
  tick();
  set_access(chatter, 1'b0);
  wait_bit(RegAccessFlag0 + 4 * (chatter / 32), chatter % 32, 20, "access flag");
  flag_case(RegAccessFlag0 + 4 * (chatter / 32), chatter % 32, IrqAccess, "access flag");
  free_access(chatter);

  // Stuck hint
  hinted = ModPrefetch;
  if (PREEMPT_EN) begin
    hint_value[hinted] = 1'b1;
    ticks(270);
    hint_value[hinted] = 1'b0;
    flag_case(RegHintFlag0 + 4 * (hinted / 32), hinted % 32, IrqHintStuck, "hint flag");
  end else begin
    hint_value[hinted] = 1'b1;
    ticks(270);
    hint_value[hinted] = 1'b0;
    expect_read(RegHintFlag1, 32'h0, "HINT_FLAG1 without the preemptive path");
  end

  // Sensor fault: one sample with bad parity in domain 2
  if (DROOP_EN) begin
    sensor_bad_parity[2] = 1'b1;
    tick();
    sensor_bad_parity[2] = 1'b0;
    ticks(2);
    expect_read(RegSensorKind0, 32'h0001_0000, "SENSOR_KIND0 after a parity fault in domain 2");
    flag_case(RegSensorFault, 2, IrqSensorFault, "sensor fault");
    expect_read(RegSensorKind0, 32'h0, "SENSOR_KIND0 after the clear");
  end
  expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS at the end");
  drain(2000);
endtask

// ============================================================================
// chatter_lowered_limit and chatter_clear_unavailable
// ============================================================================

localparam int unsigned ChatterModule = ModCrypto;

function automatic int unsigned chatter_flag_address();
  /*verilator no_inline_task*/
  return RegAccessFlag0 + 4 * (ChatterModule / 32);
endfunction

function automatic logic [31:0] monitor_word(input int unsigned chatter_limit);
  /*verilator no_inline_task*/
  return {8'd0, ResetConfig.global_cfg.stuck_limit, 12'd0, 4'(chatter_limit)};
endfunction

// Reads the chatter module's flag in the access phase of the next cycle
task automatic expect_chatter_flag(input bit expected, input string what);
  /*verilator no_inline_task*/
  logic [31:0] value;
  bit          error;
  apb_access(1'b0, chatter_flag_address(), '0, '0, value, error);
  if (error) fail($sformatf("%s: flag read ended with pslverr_o", what));
  if (value[ChatterModule % 32] !== expected) begin
    fail($sformatf("%s: chatter flag of module %0d reads %b in cycle %0d, expected %b", what,
                   ChatterModule, value[ChatterModule % 32], cycle, expected));
  end
endtask

task automatic expect_access_status(input bit expected, input string what);
  /*verilator no_inline_task*/
  logic [31:0] value;
  apb_read_word(RegIrqStatus, value);
  if (value[IrqAccess] !== expected) begin
    fail($sformatf("%s: IRQ_STATUS.ACCESS_FLAGGED reads %b, expected %b", what, value[IrqAccess],
                   expected));
  end
endtask

// One withdrawn demand with the flag read in the cycle of the falling edge
// and in the next one
task automatic withdraw_and_read(input bit in_edge_cycle, input bit after, input string what);
  /*verilator no_inline_task*/
  set_access(ChatterModule, 1'b1);
  tick();
  set_access(ChatterModule, 1'b0);
  expect_chatter_flag(in_edge_cycle, {what, ", cycle of the falling edge"});
  expect_chatter_flag(after, {what, ", cycle after the falling edge"});
  if (clk_en_o[ChatterModule] !== 1'b0) fail($sformatf("%s: a one-cycle demand woke the module",
                                                       what));
endtask

// Write of 1 to the flag in access phase a; the clear acts in a + 1, so the
// flag reads 0 from a + 2 unless a withdrawal in a + 1 sets it again.
task automatic clear_chatter_flag(input bit withdraw_with_clear, input string what);
  /*verilator no_inline_task*/
  logic [31:0] value;
  bit          error;
  set_access(ChatterModule, withdraw_with_clear);
  apb_access(1'b1, chatter_flag_address(), 32'(1) << (ChatterModule % 32), 4'hF, value, error);
  if (error) fail($sformatf("%s: flag clear ended with pslverr_o", what));
  set_access(ChatterModule, 1'b0);
  expect_chatter_flag(1'b1, {what, ", cycle the clear acts"});
  expect_chatter_flag(withdraw_with_clear, {what, ", cycle after the clear"});
endtask

task automatic chatter_start();
  /*verilator no_inline_task*/
  cycle_limit = 20000;
  stop_random_traffic();
  reset_for(3);
  ticks(10);
  if (clk_en_o[ChatterModule] !== 1'b0) fail("chatter module not OFF after reset");
endtask

// The count of withdrawn demands is above a limit lowered under it, and the
// flag waits for the next withdrawn demand.
task automatic test_chatter_lowered_limit();
  /*verilator no_inline_task*/
  chatter_start();

  // Three withdrawals stay below the reset limit of 4
  for (int unsigned i = 0; i < 3; i++) begin
    withdraw_and_read(1'b0, 1'b0, $sformatf("withdrawal %0d at limit 4", i + 1));
    ticks(2);
  end

  // Limit lowered to 2 under a count of 3
  apb_write_word(RegMonitor, monitor_word(2));
  for (int unsigned i = 0; i < 20; i++) expect_chatter_flag(1'b0, "count 3 above a limit of 2");
  expect_access_status(1'b0, "count 3 above a limit of 2");

  // The next withdrawal sets the flag at the end of its cycle
  withdraw_and_read(1'b0, 1'b1, "withdrawal 4 at limit 2");
  expect_access_status(1'b1, "flag set by withdrawal 4");

  // Cleared with the count above the limit, and set by the next withdrawal
  ticks(4);
  clear_chatter_flag(1'b0, "clear at count 4, limit 2");
  for (int unsigned i = 0; i < 10; i++) expect_chatter_flag(1'b0, "count 4 above a limit of 2");
  apb_write_word(RegMonitor, monitor_word(1));
  for (int unsigned i = 0; i < 10; i++) expect_chatter_flag(1'b0, "count 4 above a limit of 1");
  withdraw_and_read(1'b0, 1'b1, "withdrawal 5 at limit 1");

  // A limit of 0 turns the check off
  clear_chatter_flag(1'b0, "clear before the limit of 0");
  apb_write_word(RegMonitor, monitor_word(0));
  withdraw_and_read(1'b0, 1'b0, "withdrawal 6 at limit 0");

  apb_write_word(RegMonitor, monitor_word(ResetConfig.global_cfg.chatter_limit));
  apb_write_word(RegIrqStatus, 32'(1 << IrqAccess));
  expect_access_status(1'b0, "end");
  drain(1000);
endtask

// A clear while the module is unavailable leaves the count, so the flag
// stays clear until the next withdrawn demand, which sets it at once.
task automatic test_chatter_clear_unavailable();
  /*verilator no_inline_task*/
  longint last_high;
  chatter_start();

  // Four withdrawals reach the reset limit of 4
  for (int unsigned i = 0; i < 3; i++) begin
    withdraw_and_read(1'b0, 1'b0, $sformatf("withdrawal %0d", i + 1));
    ticks(2);
  end
  withdraw_and_read(1'b0, 1'b1, "withdrawal 4");
  ticks(3);

  // Clear while OFF: the flag and then the status bit stay clear
  clear_chatter_flag(1'b0, "clear at count 4");
  for (int unsigned i = 0; i < 20; i++) expect_chatter_flag(1'b0, "count 4 after the clear");
  apb_write_word(RegIrqStatus, 32'(1 << IrqAccess));
  expect_access_status(1'b0, "status clear after the flag clear");

  // Withdrawal 5 sets it again
  withdraw_and_read(1'b0, 1'b1, "withdrawal 5 after the clear");
  ticks(3);

  // A clear that acts in the cycle of a withdrawal loses
  clear_chatter_flag(1'b1, "clear with withdrawal 6");
  for (int unsigned i = 0; i < 5; i++) expect_chatter_flag(1'b1, "after a clear that lost");

  // Clear again, then let the module become available, which clears the count
  clear_chatter_flag(1'b0, "clear at count 6");
  hold_until_available(ChatterModule, 3, last_high);
  wait_off(ChatterModule, 200);
  for (int unsigned i = 0; i < 3; i++) begin
    withdraw_and_read(1'b0, 1'b0, $sformatf("withdrawal %0d after the module was available", i + 1));
    ticks(2);
  end
  withdraw_and_read(1'b0, 1'b1, "withdrawal 4 after the module was available");

  clear_chatter_flag(1'b0, "final clear");
  apb_write_word(RegIrqStatus, 32'(1 << IrqAccess));
  expect_access_status(1'b0, "end");
  drain(1000);
endtask

// ============================================================================
// apb_reset
// ============================================================================

// Reset asserted in an access phase and in the middle of a commit; an access
// phase in the first cycle after reset completes.
task automatic test_apb_reset();
  /*verilator no_inline_task*/
  logic [31:0] value;
  bit          error;
  domain_cfg_array_t next;
  cycle_limit = 30000;
  stop_random_traffic();
  for (int unsigned m = 0; m < NumModules; m++) cores[m].set_random(30, 6, 0);
  reset_for(3);
  ticks(20);

  for (int unsigned round = 0; round < 4; round++) begin
    next = changed_domains();
    write_shadow(next);
    apb_write_word(RegIrqEnable, 32'h3);
    apb_write_word(RegAging, 32'd40);
    apb_write_word(RegCtrl, 32'h1);
    ticks(round * 5 + 2);

    // Shadow write held in its access phase while reset rises, then through it
    apb_random   = 1'b0;
    apb_directed = 1'b1;
    apb_addr     = ApbAddrWidth'(shadow_address(3, ShadowBudget));
    apb_write    = 1'b1;
    apb_wdata    = 32'h0000_2020;
    apb_strobe   = 4'hF;
    apb_select   = 1'b1;
    apb_enable   = 1'b1;
    reset_request = 1'b1;
    tick();
    #1;
    if (pready_o !== 1'b0 || pslverr_o !== 1'b0 || prdata_o !== '0 || irq_o !== 1'b0) begin
      fail("APB outputs or irq_o not low with rst_ni low");
    end
    ticks(round + 1);

    // First cycle after reset: an access phase (a write to IRQ_ENABLE in even
    // rounds, a read of AGING in odd ones)
    reset_request = 1'b0;
    apb_addr      = ApbAddrWidth'(round[0] ? RegAging : RegIrqEnable);
    apb_write     = !round[0];
    apb_wdata     = 32'h1F;
    tick();
    #1;
    if (pready_o !== 1'b1 || pslverr_o !== 1'b0) begin
      fail($sformatf("access phase in the first cycle after reset: pready %b pslverr %b",
                     pready_o, pslverr_o));
    end
    if (round[0] && prdata_o !== 32'd16) fail("AGING not at its reset value after reset");
    apb_select = 1'b0;
    apb_enable = 1'b0;
    expect_read(RegIrqEnable, round[0] ? 32'h0 : {27'd0, DROOP_EN, 1'b1, PREEMPT_EN, 2'b11},
                "IRQ_ENABLE after the first access");
    expect_read(RegStatus, 32'h0, "STATUS after a reset in a commit");
    expect_read(RegCommitResult, 32'h0, "COMMIT_RESULT after reset");
    expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS after reset");
    check_shadow(reset_domains(), "shadow after reset");
    if (regs.commits_done != 0) fail("apb_reset: the abandoned commit swapped");
    apb_write_word(RegIrqEnable, 32'h0);
    ticks(50);
  end
  drain(4000);
  report_figures();
endtask

// ============================================================================
// Sub-entry counts
// ============================================================================

function automatic logic [31:0] count_word(input sub_count_array_t counts);
  /*verilator no_inline_task*/
  logic [31:0] value;
  value = '0;
  for (int unsigned r = 0; r < MaxProgressive; r++) begin
    if (regs.row_used(r)) value[4*r+:4] = counts[r];
  end
  return value;
endfunction

function automatic int unsigned sub_clocks_on(input int unsigned row);
  /*verilator no_inline_task*/
  int unsigned count;
  count = 0;
  for (int unsigned k = 0; k < MaxSubEntries; k++) if (sub_clk_en_o[row][k]) count++;
  return count;
endfunction

// Row 2 above its map count and row 4 at zero: the commit reports row 2. In the
// reduced build the register reads zero and the commit is done.
task automatic test_cfg_reject_sub_count();
  /*verilator no_inline_task*/
  sub_count_array_t counts;
  logic [31:0]      value;
  bit               error;
  longint           request;
  logic [31:0]      expected;
  cycle_limit = 20000;
  stop_random_traffic();
  for (int unsigned m = 0; m < NumModules; m++) cores[m].set_random(30, 6, 0);
  reset_for(3);
  ticks(40);

  expect_read(RegSubCount, count_word(ResetConfig.sub_count), "SUB_COUNT after reset");
  counts    = ResetConfig.sub_count;
  counts[2] = sub_count_t'(int'(ProgressiveMap[2].sub_count) + 1);
  counts[4] = '0;
  apb_write_word(RegSubCount, count_word(counts));
  expect_read(RegSubCount, count_word(counts), "SUB_COUNT as written");
  expected = PROGRESSIVE_EN ? result_word(6, 0, 2, int'(ProgressiveMap[2].module_id))
                            : result_word(1, 0, 0, 0);

  apb_access(1'b1, RegCtrl, 32'h1, 4'h1, value, error);
  request = cycle;
  // A count write while busy is refused like any shadow write. Without the
  // sequencer the register is removed and completes without error.
  apb_access(1'b1, RegSubCount, 32'h0, 4'hF, value, error);
  if (error !== PROGRESSIVE_EN) fail($sformatf("SUB_COUNT write during a commit: pslverr_o %b", error));
  while (cycle < request + NumDomains + 5) apb_access(1'b0, RegCommitResult, '0, '0, value, error);
  if (value !== expected) begin
    fail($sformatf("sub-entry count commit: COMMIT_RESULT %h, expected %h", value, expected));
  end
  $display("  sub-entry count commit result %h", value);
  ticks(300);
  apb_write_word(RegSubCount, count_word(ResetConfig.sub_count));
  apb_write_word(RegCtrl, 32'h1);
  ticks(NumDomains + 6);
  expect_read(RegCommitResult, result_word(1, 0, 0, 0), "repaired sub-entry counts");
  drain(4000);
  report_figures();
endtask

// Counts committed while the module is off act on its next walk; a count
// committed while it is on waits until it is fully off again. A walk of count c
// takes c steps, the last switching every remaining sub-clock, so the steps
// are counted on each row.
task automatic walk_rows(input int unsigned bank, input int unsigned vector, input bit wake,
                         output int unsigned bank_steps, output int unsigned vector_steps);
  /*verilator no_inline_task*/
  int unsigned bank_last;
  int unsigned vector_last;
  longint      start;
  bank_steps   = 0;
  vector_steps = 0;
  bank_last    = sub_clocks_on(0);
  vector_last  = sub_clocks_on(4);
  set_access(bank, wake);
  set_access(vector, wake);
  start = cycle;
  while (cycle < start + 300) begin
    tick();
    if (sub_clocks_on(0) != bank_last) bank_steps++;
    if (sub_clocks_on(4) != vector_last) vector_steps++;
    bank_last   = sub_clocks_on(0);
    vector_last = sub_clocks_on(4);
    if (wake && available_o[bank] && available_o[vector]) break;
    if (!wake && !clk_en_o[bank] && !clk_en_o[vector]) break;
  end
  ticks(4);
endtask

// Reset set with the weights of two modules scaled, with the sequencer, to
// cover the last step at a count: the reset weight per sub-entry times the
// sub-entries of that step
function automatic domain_cfg_array_t covering_domains(input int unsigned bank,
                                                       input int unsigned bank_factor,
                                                       input int unsigned vector,
                                                       input int unsigned vector_factor);
  /*verilator no_inline_task*/
  domain_cfg_array_t cfg;
  int unsigned       module_id;
  cfg = reset_domains();
  if (!PROGRESSIVE_EN) return cfg;
  for (int unsigned d = 0; d < NumDomains; d++) begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (!Floorplan[d][e].valid) continue;
      module_id = int'(Floorplan[d][e].module_id);
      if (module_id == bank) cfg[d].entry[e].weight *= weight_t'(bank_factor);
      if (module_id == vector) cfg[d].entry[e].weight *= weight_t'(vector_factor);
    end
  end
  return cfg;
endfunction

task automatic test_cfg_sub_count_commit();
  /*verilator no_inline_task*/
  sub_count_array_t counts;
  int unsigned      bank;
  int unsigned      vector;
  int unsigned      bank_steps;
  int unsigned      vector_steps;
  cycle_limit = 20000;
  stop_random_traffic();
  reset_for(3);
  ticks(20);
  bank   = int'(ProgressiveMap[0].module_id);
  vector = int'(ProgressiveMap[4].module_id);

  // The weights committed with each count cover its last step
  counts    = ResetConfig.sub_count;
  counts[0] = sub_count_t'(3);
  counts[4] = sub_count_t'(2);
  write_shadow_changes(covering_domains(bank, int'(ProgressiveMap[0].sub_count) - 2, vector,
                                int'(ProgressiveMap[4].sub_count) - 1));
  apb_write_word(RegSubCount, count_word(counts));
  apb_write_word(RegCtrl, 32'h1);
  ticks(NumDomains + 6);
  expect_read(RegCommitResult, result_word(1, 0, 0, 0), "count commit");

  walk_rows(bank, vector, 1'b1, bank_steps, vector_steps);
  $display("  walk up after the commit: bank %0d in %0d steps, vector register file %0d in %0d",
           bank, bank_steps, vector, vector_steps);
  if (PROGRESSIVE_EN && (bank_steps != 3 || vector_steps != 2)) begin
    fail("committed sub-entry counts not used on the next walk");
  end

  // Back to the map counts while both are on: both are idle on after the swap
  // and take the map counts before they walk down
  write_shadow_changes(reset_domains());
  apb_write_word(RegSubCount, count_word(ResetConfig.sub_count));
  apb_write_word(RegCtrl, 32'h1);
  ticks(NumDomains + 6);
  expect_read(RegCommitResult, result_word(1, 0, 0, 0), "count commit while on");
  walk_rows(bank, vector, 1'b0, bank_steps, vector_steps);
  $display("  walk down: %0d and %0d steps", bank_steps, vector_steps);
  if (PROGRESSIVE_EN && (bank_steps != int'(ProgressiveMap[0].sub_count) ||
                         vector_steps != int'(ProgressiveMap[4].sub_count))) begin
    fail("a module idle on at the swap did not walk down at the committed count");
  end
  ticks(10);
  walk_rows(bank, vector, 1'b1, bank_steps, vector_steps);
  $display("  walk up once fully off: %0d and %0d steps", bank_steps, vector_steps);
  if (PROGRESSIVE_EN && (bank_steps != int'(ProgressiveMap[0].sub_count) ||
                         vector_steps != int'(ProgressiveMap[4].sub_count))) begin
    fail("the map counts did not return after the module was fully off");
  end
  free_access(bank);
  free_access(vector);
  drain(4000);
  report_figures();
endtask
