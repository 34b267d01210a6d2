// ============================================================================
// bdt_tb_queue_tests.svh : scan order changes of the admission queues
// ============================================================================

// Included inside module bdt_tb_top, after the effective pair tests.

// ============================================================================
// Shared helpers
// ============================================================================

function automatic void set_module_entry(inout domain_cfg_array_t cfg, input int unsigned d,
                                         input int unsigned m, input bit enable,
                                         input int unsigned weight);
  /*verilator no_inline_task*/
  cfg[d].entry[module_entry(d, m)].enable = enable;
  cfg[d].entry[module_entry(d, m)].weight = weight_t'(weight);
endfunction

// Requests a commit of the shadow set already written and returns its request
// cycle c and the decision cycle r = c + D + 2.
task automatic queue_commit_request(output longint request, output longint decision);
  /*verilator no_inline_task*/
  logic [31:0] value;
  bit          error;
  apb_access(1'b1, RegCtrl, 32'h1, 4'h1, value, error);
  if (error) fail("commit request ended with pslverr_o");
  request  = cycle;
  decision = request + NumDomains + 2;
endtask

// Cycle in which clk_en_o of each listed module rises, watched up to a limit
task automatic watch_rises(input bit [MaxModules-1:0] modules, input longint last_cycle,
                           output longint rise [MaxModules]);
  /*verilator no_inline_task*/
  for (int unsigned m = 0; m < MaxModules; m++) rise[m] = -1;
  while (cycle < last_cycle) begin
    tick();
    for (int unsigned m = 0; m < NumModules; m++) begin
      if (modules[m] && rise[m] < 0 && clk_en_o[m] && !history_clk_en[1][m]) rise[m] = cycle;
    end
  end
endtask

task automatic expect_rise(input longint rise [MaxModules], input int unsigned m,
                           input longint expected, input string what);
  /*verilator no_inline_task*/
  $display("  %s: clk_en_o[%0d] rose in %0d, expected %0d", what, m, rise[m], expected);
  if (rise[m] != expected) begin
    fail($sformatf("%s: clk_en_o of module %0d rose in %0d, expected %0d", what, m, rise[m],
                   expected));
  end
endtask

// ============================================================================
// q2_commit_permutes_order
// ============================================================================

// Domain 4 holds five certain modules at weight 7 under a per-cycle budget
// of 12, so its scan accepts one ON per cycle in queue order. Modules 4, 7
// and 12 are made certain by disabling their entries in domains 5, 7 and 8,
// and the shared entries of domain 4 never request.
localparam int unsigned OrderDomain  = 4;
localparam int unsigned OrderFirst   = 0;   // entry 0
localparam int unsigned OrderSecond  = 4;   // entry 1
localparam int unsigned OrderThird   = 7;   // entry 2
localparam int unsigned OrderHead    = 8;   // entry 3, ON before the commit
localparam int unsigned OrderFourth  = 12;  // entry 4
localparam int unsigned OrderOutside = 1;   // certain in domain 5, whose order stays
localparam int unsigned OrderWeight  = 7;

function automatic domain_cfg_array_t order_set(input bit permuted);
  /*verilator no_inline_task*/
  domain_cfg_array_t cfg;
  cfg = reset_domains();
  set_module_entry(cfg, 5, OrderSecond, 1'b0, 6);
  set_module_entry(cfg, 7, OrderThird, 1'b0, 6);
  set_module_entry(cfg, 8, OrderFourth, 1'b0, 5);
  set_module_entry(cfg, OrderDomain, OrderFirst, 1'b1, OrderWeight);
  set_module_entry(cfg, OrderDomain, OrderSecond, 1'b1, OrderWeight);
  set_module_entry(cfg, OrderDomain, OrderThird, 1'b1, OrderWeight);
  set_module_entry(cfg, OrderDomain, OrderFourth, 1'b1, OrderWeight);
  cfg[OrderDomain].normal = '{up: 8'd12, down: 8'd12, window_up: 10'd64, window_down: 10'd64};
  // Positions 0 to 4 reversed, so entry 0 sits at position 4
  if (permuted) begin
    for (int unsigned p = 0; p < 5; p++) cfg[OrderDomain].order[p] = entry_id_t'(4 - p);
  end
  return cfg;
endfunction

// The commit reverses positions 0 to 4 of domain 4 while ON requests of its
// modules at entries 0, 1, 2 and 4 and of module 1 in domain 5 register in
// the swap cycle s, which is the only held cycle. Domain 5 accepts module 1
// in s + 1. Domain 4 accepts nothing in s + 1 and then scans the new order
// from its held certain head, position 4: entry 0 (position 4), entry 4
// (position 0), entry 2 (position 2) and entry 1 (position 3), one per
// cycle from s + 2. The old order from the same head would give entries 4,
// 0, 1 and 2.
task automatic test_q2_commit_permutes_order();
  /*verilator no_inline_task*/
  bit [MaxModules-1:0] waiting;
  longint              request;
  longint              decision;
  longint              swap;
  longint              rise [MaxModules];
  bit                  accepted;
  cycle_limit = 20000;
  stop_random_traffic();
  reset_for(3);
  ticks(10);

  write_shadow_changes(order_set(1'b0));
  commit_and_follow(request, decision, swap, accepted);
  if (!accepted) fail($sformatf("q2_commit_permutes_order: first set rejected with %h", regs.result));
  ticks(10);

  // Entry 3 alone at position 3 moves the certain head to 4; the module
  // stays ON through the test.
  set_access(OrderHead, 1'b1);
  wait_available(OrderHead, 60);
  ticks(10);

  write_shadow_changes(order_set(1'b1));
  waiting = '0;
  waiting[OrderFirst]   = 1'b1;
  waiting[OrderSecond]  = 1'b1;
  waiting[OrderThird]   = 1'b1;
  waiting[OrderFourth]  = 1'b1;
  waiting[OrderOutside] = 1'b1;

  // Access from r - 1 gives demand in r and requests registered in r + 1
  queue_commit_request(request, decision);
  while (cycle < decision - 2) tick();
  for (int unsigned m = 0; m < NumModules; m++) if (waiting[m]) set_access(m, 1'b1);
  swap = -1;
  while (swap < 0) begin
    tick();
    if (regs.swapped) swap = cycle;
    if (cycle > decision + 4) fail("q2_commit_permutes_order: the commit did not swap");
  end
  if (swap != decision + 1) begin
    fail($sformatf("q2_commit_permutes_order: swap in %0d, expected r + 1 = %0d", swap,
                   decision + 1));
  end
  for (int unsigned m = 0; m < NumModules; m++) begin
    if (waiting[m] && (!model.req[m].valid || clk_en_o[m])) begin
      fail($sformatf("q2_commit_permutes_order: module %0d not waiting with its request registered at the swap",
                     m));
    end
  end
  $display("  commit requested %0d, decided %0d, swapped %0d", request, decision, swap);

  watch_rises(waiting, swap + 16, rise);
  expect_rise(rise, OrderOutside, swap + 3, "domain 5, order unchanged, accepted in s + 1");
  expect_rise(rise, OrderFirst, swap + 4, "entry 0 at new position 4, accepted in s + 2");
  expect_rise(rise, OrderFourth, swap + 5, "entry 4 at new position 0, accepted in s + 3");
  expect_rise(rise, OrderThird, swap + 6, "entry 2 at new position 2, accepted in s + 4");
  expect_rise(rise, OrderSecond, swap + 7, "entry 1 at new position 3, accepted in s + 5");
  expect_read(RegCommitResult, result_word(1, 0, 0, 0), "commit of the permuted order");

  for (int unsigned m = 0; m < NumModules; m++) if (waiting[m]) free_access(m);
  free_access(OrderHead);
  drain(2000);
  report_figures();
endtask

// ============================================================================
// q2_effective_enable_load
// ============================================================================

// L2 bank 60 (row 0, domains 0, 1, 12 and 13) walks with its entry enabled
// in domain 0 only. A commit enables its entry in domain 1 as well. The bank
// is at rest and loads the new pair at the end of s + 1, which adds a
// candidate to domain 1. Its entry in domain 0 is shared before and after,
// as every entry of a sequenced module, so domain 0 keeps its classes. ON
// requests of the branch units 22 (domain 0) and 23 (domain 1) and of the
// crypto unit 58 (domain 3) register in s + 2. Domain 1 accepts nothing in
// s + 2, so unit 23 is accepted in s + 3 and its clock rises in s + 5.
// Domains 0 and 3 accept units 22 and 58 in s + 2.
localparam int unsigned LoadRow      = 0;
localparam int unsigned LoadKept     = 22;  // certain in domain 0
localparam int unsigned LoadAdded    = 23;  // certain in domain 1
localparam int unsigned LoadOutside  = ModCrypto;

function automatic domain_cfg_array_t load_set(input bit second_domain);
  /*verilator no_inline_task*/
  domain_cfg_array_t cfg;
  int unsigned       bank;
  cfg  = reset_domains();
  bank = prog_module(LoadRow);
  for (int unsigned d = 1; d < NumDomains; d++) begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (Floorplan[d][e].valid && int'(Floorplan[d][e].module_id) == bank) begin
        cfg[d].entry[e].enable = (d == 1) && second_domain;
      end
    end
  end
  return cfg;
endfunction

function automatic logic [31:0] load_effective_word(input bit second_domain);
  /*verilator no_inline_task*/
  logic [31:0] value;
  value = effective_reset_word(LoadRow);
  value[27:24] = second_domain ? 4'b0011 : 4'b0001;
  return value;
endfunction

task automatic test_q2_effective_enable_load();
  /*verilator no_inline_task*/
  bit [MaxModules-1:0] waiting;
  longint              request;
  longint              decision;
  longint              swap;
  longint              rise [MaxModules];
  bit                  accepted;
  int unsigned         bank;
  logic [MaxDomains-1:0] expected_reload;
  if (!PROGRESSIVE_EN) fail("q2_effective_enable_load needs the progressive sequencer");
  if (setup != SetupDefault) fail("q2_effective_enable_load needs the default configuration");
  cycle_limit = 20000;
  stop_random_traffic();
  reset_for(3);
  ticks(10);
  bank = prog_module(LoadRow);

  // Bank certain in domain 0, loaded at rest
  write_shadow_changes(load_set(1'b0));
  commit_and_follow(request, decision, swap, accepted);
  if (!accepted) fail($sformatf("q2_effective_enable_load: first set rejected with %h", regs.result));
  ticks(4);
  expect_read(RegEffective0 + 4 * LoadRow, load_effective_word(1'b0), "pair with domain 0 only");

  // Enable domain 1; the swap falls in r + 1 with nothing in flight
  write_shadow_changes(load_set(1'b1));
  waiting = '0;
  waiting[LoadKept]    = 1'b1;
  waiting[LoadAdded]   = 1'b1;
  waiting[LoadOutside] = 1'b1;
  queue_commit_request(request, decision);
  // Access from s = r + 1 gives demand in s + 1 and requests in s + 2
  while (cycle < decision) tick();
  for (int unsigned m = 0; m < NumModules; m++) if (waiting[m]) set_access(m, 1'b1);
  tick();
  if (!regs.swapped) fail($sformatf("q2_effective_enable_load: no swap in r + 1 = %0d", cycle));
  swap = cycle;
  tick();
  if (!model.sequencer[bank].pair_changed) begin
    fail($sformatf("q2_effective_enable_load: the bank did not load its pair at the end of s + 1 = %0d",
                   cycle));
  end
  expected_reload    = '0;
  expected_reload[1] = 1'b1;
  if (model.pair_reload != expected_reload) begin
    fail($sformatf("q2_effective_enable_load: model reloads domains %b after the load, expected 1",
                   model.pair_reload));
  end
  for (int unsigned m = 0; m < NumModules; m++) begin
    if (waiting[m] && (!model.req[m].valid || clk_en_o[m])) begin
      fail($sformatf("q2_effective_enable_load: module %0d has no request registered for s + 2", m));
    end
  end
  $display("  commit requested %0d, decided %0d, swapped %0d, pair loaded at the end of %0d",
           request, decision, swap, cycle);

  watch_rises(waiting, swap + 12, rise);
  expect_rise(rise, LoadOutside, swap + 4, "domain 3, no load, accepted in s + 2");
  expect_rise(rise, LoadKept, swap + 4, "domain 0, classes kept, accepted in s + 2");
  expect_rise(rise, LoadAdded, swap + 5, "domain 1, candidate added, accepted in s + 3");
  expect_read(RegEffective0 + 4 * LoadRow, load_effective_word(1'b1), "pair with domains 0 and 1");

  for (int unsigned m = 0; m < NumModules; m++) if (waiting[m]) free_access(m);
  drain(2000);
  report_figures();
endtask
