// ============================================================================
// bdt_netlist_tb.sv : top-level test of the layout-size netlist
// ============================================================================

`timescale 1ns / 1ps

module bdt_netlist_tb;

  // ==========================================================================
  // Layout size
  // ==========================================================================

  localparam int NumModules     = 19;
  localparam int NumDomains     = 4;
  localparam int NumEntries     = 12;
  localparam int NumProgressive = 2;
  localparam int MaxSubEntries  = 8;
  localparam int SensorWidth    = 8;
  localparam int ThrottleWidth  = 2;
  localparam int AddrWidth      = 12;
  localparam int DataWidth      = 32;
  localparam int SubWidth       = NumProgressive * MaxSubEntries;
  localparam int WindowLength   = 8;

  // ==========================================================================
  // Reset configuration and test settings
  // ==========================================================================

  localparam int IdleThreshold  = 16;
  localparam int Residency      = 8;
  localparam int Settle         = 4;
  localparam int AgingThreshold = 16;
  localparam int BudgetUp       = 16;
  localparam int BudgetDown     = 16;
  localparam int WindowUp       = 32;
  localparam int WindowDown     = 32;

  localparam int ResetCycles    = 5;
  localparam int ReportLimit    = 20;

  // Watchdog of each test, in cycles
  localparam int SmokeCycles     = 3000;
  localparam int FloorplanCycles = 4000;

  // Register offsets
  localparam logic [AddrWidth-1:0] IdAddr        = 12'h000;
  localparam logic [AddrWidth-1:0] CtrlAddr      = 12'h004;
  localparam logic [AddrWidth-1:0] StatusAddr    = 12'h008;
  localparam logic [AddrWidth-1:0] ResultAddr    = 12'h00C;
  localparam logic [AddrWidth-1:0] IrqStatusAddr = 12'h010;
  localparam logic [AddrWidth-1:0] IrqEnableAddr = 12'h014;
  localparam logic [AddrWidth-1:0] AgingAddr     = 12'h018;
  localparam logic [AddrWidth-1:0] UnmappedAddr  = 12'h034;
  localparam logic [AddrWidth-1:0] Order0Addr    = 12'h400;
  localparam logic [AddrWidth-1:0] Order1Addr    = 12'h404;
  localparam logic [AddrWidth-1:0] Entry0Addr    = 12'h408;
  localparam logic [AddrWidth-1:0] BudgetAddr    = 12'h414;
  localparam logic [AddrWidth-1:0] WindowAddr    = 12'h418;
  localparam logic [AddrWidth-1:0] Shadow4Addr   = 12'h500;
  localparam logic [AddrWidth-1:0] ModuleCfgAddr = 12'h800;
  localparam logic [AddrWidth-1:0] TelemetryAddr = 12'hA00;

  // Telemetry counters of each domain
  localparam logic [AddrWidth-1:0] TelemetryStride = 12'h010;
  localparam logic [AddrWidth-1:0] DeniedOffset    = 12'h000;
  localparam logic [AddrWidth-1:0] ThrottleOffset  = 12'h004;
  localparam logic [AddrWidth-1:0] RampUpOffset    = 12'h008;
  localparam logic [AddrWidth-1:0] RampDownOffset  = 12'h00C;

  // Reset values of the interface, Section 11
  localparam logic [DataWidth-1:0] AgingReset     = 32'd16;
  localparam logic [DataWidth-1:0] ModuleCfgReset = 32'h0044_2010;
  localparam logic [DataWidth-1:0] Order0Reset    = 32'h7654_3210;
  localparam logic [DataWidth-1:0] Order1Reset    = 32'h0000_BA98;
  localparam logic [DataWidth-1:0] BudgetReset    = 32'h0000_1010;
  localparam logic [DataWidth-1:0] WindowReset    = 32'h0020_0020;
  // Entries 0 to 3 of domain 0 are modules 0, 4, 7 and 8, enabled
  localparam logic [DataWidth-1:0] Entry0Reset    = 32'h8886_8686;

  // Commit of the reset set with four domains: decision in c + 6, swap in
  // c + 7 when nothing is accepted, irq_o from the register in c + 8
  localparam int CommitIrqDelay = NumDomains + 4;

  // Sensor codes above the light threshold and its hysteresis, changed every
  // sample so that the stuck check stays quiet
  localparam logic [SensorWidth-1:0] SensorHigh = 8'd162;
  localparam logic [SensorWidth-1:0] SensorLow  = 8'd158;

  // Modules in domain 0 alone and in domain 1 alone
  localparam int AccessModule = 0;
  localparam int HintModule   = 1;

  // ==========================================================================
  // Floorplan of bdt_layout_top
  // ==========================================================================

  // Layout floorplan of the interface, Section 2.1: the module at each entry
  // of each domain, entry 0 first. Every domain has all 12 entries filled.
  function automatic int module_at(input int d, input int e);
    int row [NumEntries];
    case (d)
      0:       row = '{0, 4, 7, 8, 10, 11, 12, 13, 14, 15, 16, 18};
      1:       row = '{1, 4, 5, 8, 9, 11, 12, 13, 14, 15, 17, 18};
      2:       row = '{2, 5, 6, 8, 9, 10, 12, 13, 14, 15, 16, 18};
      default: row = '{3, 6, 7, 9, 10, 11, 12, 13, 14, 15, 17, 18};
    endcase
    return row[e];
  endfunction

  // Entry of module m in domain d, or -1
  function automatic int entry_of(input int m, input int d);
    int entry;
    entry = -1;
    for (int e = 0; e < NumEntries; e++) if (module_at(d, e) == m) entry = e;
    return entry;
  endfunction

  function automatic logic [NumDomains-1:0] domains_of(input int m);
    logic [NumDomains-1:0] member;
    for (int d = 0; d < NumDomains; d++) member[d] = entry_of(m, d) >= 0;
    return member;
  endfunction

  // Default weight by module number, charged per step
  function automatic int weight_of(input int m);
    if (m < 8) return 6;
    if (m < 12) return 8;
    if (m < 14) return 5;
    return 8;
  endfunction

  // Progressive rows: module 15 with six sub-entries, module 18 with four
  function automatic int row_of(input int m);
    if (m == 15) return 0;
    if (m == 18) return 1;
    return -1;
  endfunction

  function automatic int module_of_row(input int r);
    return (r == 0) ? 15 : 18;
  endfunction

  function automatic int sub_count_of_row(input int r);
    return (r == 0) ? 6 : 4;
  endfunction

  // ==========================================================================
  // Netlist under test
  // ==========================================================================

  logic                                clk;
  logic                                rst_n;
  logic [NumModules-1:0]               access;
  logic [NumModules-1:0]               hint;
  wire  [NumModules-1:0]               clk_en;
  wire  [SubWidth-1:0]                 sub_clk_en;
  wire  [NumModules-1:0]               available;
  logic [NumDomains*SensorWidth-1:0]   sensor_code;
  logic [NumDomains-1:0]               sensor_valid;
  logic [NumDomains-1:0]               sensor_parity;
  wire  [NumDomains*ThrottleWidth-1:0] throttle;
  logic [AddrWidth-1:0]                paddr;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic [DataWidth-1:0]                pwdata;
  logic [DataWidth/8-1:0]              pstrb;
  logic [2:0]                          pprot;
  wire  [DataWidth-1:0]                prdata;
  wire                                 pready;
  wire                                 pslverr;
  wire                                 irq;

  bdt_layout_top u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .access_i       (access),
    .hint_i         (hint),
    .clk_en_o       (clk_en),
    .sub_clk_en_o   (sub_clk_en),
    .available_o    (available),
    .sensor_code_i  (sensor_code),
    .sensor_valid_i (sensor_valid),
    .sensor_parity_i(sensor_parity),
    .throttle_o     (throttle),
    .paddr_i        (paddr),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .pwdata_i       (pwdata),
    .pstrb_i        (pstrb),
    .pprot_i        (pprot),
    .prdata_o       (prdata),
    .pready_o       (pready),
    .pslverr_o      (pslverr),
    .irq_o          (irq)
  );

  // ==========================================================================
  // Clock, cycle count and checks
  // ==========================================================================

  int    cycle;
  int    cycle_limit;
  int    errors;
  int    checks;
  string test_name;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Inputs change at the falling edge, so the value seen with count c
  // belongs to cycle c.
  task automatic tick();
    @(posedge clk);
    @(negedge clk);
    cycle++;
    if (cycle > cycle_limit) begin
      $display("FAIL: watchdog, %0d cycles", cycle_limit);
      $display("netlist: %0d checks, %0d failed", checks, errors + 1);
      $display("netlist: 0 passed, 1 failed");
      $display("TEST FAILED: test %s stopped by the watchdog after %0d cycles", test_name,
               cycle_limit);
      $finish;
    end
  endtask

  task automatic ticks(input int count);
    repeat (count) tick();
  endtask

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= ReportLimit) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // ==========================================================================
  // Sensors
  // ==========================================================================

  // Even parity over the code and the parity bit
  always @(negedge clk) begin
    for (int d = 0; d < NumDomains; d++) begin
      sensor_code[d*SensorWidth+:SensorWidth] <= cycle[0] ? SensorHigh : SensorLow;
      sensor_parity[d] <= ^(cycle[0] ? SensorHigh : SensorLow);
    end
    sensor_valid <= '1;
  end

  // ==========================================================================
  // Output monitor
  // ==========================================================================

  // Every output is sampled a quarter period before each rising edge, in
  // reset and from the first cycle after its release, bit by bit. The rules
  // below come from the interface and the layout floorplan, never from the
  // design.

  bit  monitor_on;
  bit  irq_allowed;
  int  unknown_cycles;
  int  first_unknown;
  int  monitored_cycles;

  logic [NumModules-1:0] clk_last;
  logic [NumModules-1:0] available_last;
  logic [SubWidth-1:0]   sub_last;
  int                    available_low_run [NumModules];
  int                    last_up_edge [NumModules];
  bit                    up_since_fall [NumModules];
  int                    step_history [NumDomains][WindowLength];
  int                    worst_up [NumDomains];
  int                    worst_down [NumDomains];
  int                    clk_rise [NumModules];
  int                    available_rise [NumModules];
  int                    available_fall [NumModules];
  int                    clk_fall [NumModules];

  function automatic bit bit_known(input logic value);
    return (value === 1'b0) || (value === 1'b1);
  endfunction

  // Names every unknown output bit of this sample
  function automatic string unknown_bits();
    string text;
    text = "";
    for (int i = 0; i < NumModules; i++) begin
      if (!bit_known(clk_en[i])) text = {text, $sformatf(" clk_en_o[%0d]=%b", i, clk_en[i])};
      if (!bit_known(available[i])) begin
        text = {text, $sformatf(" available_o[%0d]=%b", i, available[i])};
      end
    end
    for (int i = 0; i < SubWidth; i++) begin
      if (!bit_known(sub_clk_en[i])) begin
        text = {text, $sformatf(" sub_clk_en_o[%0d][%0d]=%b", i / MaxSubEntries,
                                i % MaxSubEntries, sub_clk_en[i])};
      end
    end
    for (int i = 0; i < NumDomains * ThrottleWidth; i++) begin
      if (!bit_known(throttle[i])) begin
        text = {text, $sformatf(" throttle_o[%0d][%0d]=%b", i / ThrottleWidth,
                                i % ThrottleWidth, throttle[i])};
      end
    end
    for (int i = 0; i < DataWidth; i++) begin
      if (!bit_known(prdata[i])) text = {text, $sformatf(" prdata_o[%0d]=%b", i, prdata[i])};
    end
    if (!bit_known(pready)) text = {text, $sformatf(" pready_o=%b", pready)};
    if (!bit_known(pslverr)) text = {text, $sformatf(" pslverr_o=%b", pslverr)};
    if (!bit_known(irq)) text = {text, $sformatf(" irq_o=%b", irq)};
    return text;
  endfunction

  task automatic reset_monitor();
    clk_last       = '0;
    available_last = '0;
    sub_last       = '0;
    for (int m = 0; m < NumModules; m++) begin
      available_low_run[m] = 3;
      last_up_edge[m]      = -1;
      up_since_fall[m]     = 1'b0;
      clk_rise[m]          = -1;
      available_rise[m]    = -1;
      available_fall[m]    = -1;
      clk_fall[m]          = -1;
    end
    for (int d = 0; d < NumDomains; d++) begin
      worst_up[d]   = 0;
      worst_down[d] = 0;
      for (int i = 0; i < WindowLength; i++) step_history[d][i] = 0;
    end
  endtask

  // Known outputs and their reset values
  task automatic check_known(input bit in_reset);
    string missing;
    missing = unknown_bits();
    checks++;
    if (missing != "") begin
      errors++;
      unknown_cycles++;
      if (first_unknown < 0) first_unknown = cycle;
      if (unknown_cycles <= ReportLimit) begin
        if (in_reset) $display("FAIL cycle %0d: unknown output in reset:%s", cycle, missing);
        else $display("FAIL cycle %0d: unknown output:%s", cycle, missing);
      end
    end
    if (in_reset) begin
      check(clk_en === '0 && sub_clk_en === '0 && available === '0 && throttle === '0,
            $sformatf("in reset: clk_en_o %b, sub_clk_en_o %b, available_o %b, throttle_o %b",
                      clk_en, sub_clk_en, available, throttle));
      check(pready === 1'b0 && pslverr === 1'b0 && prdata === '0 && irq === 1'b0,
            $sformatf("in reset: pready_o %b, pslverr_o %b, prdata_o %h, irq_o %b", pready,
                      pslverr, prdata, irq));
    end
  endtask

  // APB4 slave: ready in every access phase, no data or error outside one
  task automatic check_bus();
    if (psel && penable) begin
      check(pready === 1'b1, $sformatf("pready_o %b in an access phase", pready));
      if (pwrite) check(prdata === '0, $sformatf("prdata_o %h in a write", prdata));
    end else begin
      check(pslverr === 1'b0 && prdata === '0,
            $sformatf("pslverr_o %b, prdata_o %h outside an access phase", pslverr, prdata));
    end
    check(irq_allowed || irq === 1'b0, $sformatf("irq_o %b with no enabled flag", irq));
    check(throttle === '0, $sformatf("throttle_o %h with the sensors at nominal codes", throttle));
  endtask

  // Gating states seen at the ports, Sections 5 and 10
  task automatic check_gating(input int m);
    int  row;
    bit  up;
    bit  down;
    logic [MaxSubEntries-1:0] bits;
    logic [MaxSubEntries-1:0] bits_last;
    int  changes;
    int  count;

    row = row_of(m);
    if (row >= 0) begin
      bits      = sub_clk_en[row*MaxSubEntries+:MaxSubEntries];
      bits_last = sub_last[row*MaxSubEntries+:MaxSubEntries];
      count     = sub_count_of_row(row);
      changes   = 0;
      for (int k = 0; k < MaxSubEntries; k++) changes += (bits[k] !== bits_last[k]);
      up   = (bits & ~bits_last) != '0;
      down = (bits_last & ~bits) != '0;
      check(changes <= 1, $sformatf("module %0d: %0d sub-clock enables changed in one cycle",
                                    m, changes));
      check(bits >> count == '0, $sformatf("module %0d: sub_clk_en_o %b above its %0d sub-entries",
                                           m, bits, count));
      check(((bits + 1) & bits) == '0, $sformatf("module %0d: sub_clk_en_o %b not in ascending order",
                                                 m, bits));
      check(clk_en[m] === bits[0], $sformatf("module %0d: clk_en_o %b with sub-entry 0 at %b",
                                             m, clk_en[m], bits[0]));
      if (available[m] === 1'b1) begin
        check(bits == (1 << count) - 1, $sformatf("module %0d: available_o with sub_clk_en_o %b",
                                                  m, bits));
      end
    end else begin
      up   = clk_en[m] && !clk_last[m];
      down = !clk_en[m] && clk_last[m];
    end

    if (up && clk_rise[m] < 0) clk_rise[m] = cycle;
    if (down) clk_fall[m] = cycle;
    check(available[m] !== 1'b1 || clk_en[m] === 1'b1,
          $sformatf("available_o[%0d] high while clk_en_o is low", m));
    check(!down || (available_low_run[m] >= 3 && !available[m]),
          $sformatf("module %0d stepped down %0d cycles after available_o fell", m,
                    available_low_run[m]));
    if (up) begin
      last_up_edge[m]  = cycle;
      up_since_fall[m] = 1'b1;
    end

    // Available rises the settle time after the last step up, or at once
    // when a parking module is woken again.
    if (available[m] && !available_last[m]) begin
      if (available_rise[m] < 0) available_rise[m] = cycle;
      if (up_since_fall[m]) begin
        check(cycle == last_up_edge[m] + Settle,
              $sformatf("available_o[%0d] rose in %0d, last step up in %0d, settle %0d", m,
                        cycle, last_up_edge[m], Settle));
      end
      up_since_fall[m] = 1'b0;
    end
    if (!available[m] && available_last[m]) available_fall[m] = cycle;
    available_low_run[m] = available[m] ? 0 : available_low_run[m] + 1;
  endtask

  // Steps from the enable edges, checked against the budgets of every
  // window of one to eight cycles that ends with a step. The telemetry peaks
  // follow the charged bounds, in which a progressive step adds its weight
  // to one side only.
  task automatic check_budgets();
    int  step [NumDomains];
    int  charged_up [NumDomains];
    int  charged_low [NumDomains];
    bit  touched [NumDomains];
    int  row;
    int  delta;
    int  window;
    logic [NumDomains-1:0] member;

    for (int d = 0; d < NumDomains; d++) begin
      step[d]        = 0;
      charged_up[d]  = 0;
      charged_low[d] = 0;
      touched[d]     = 1'b0;
    end
    for (int m = 0; m < NumModules; m++) begin
      row   = row_of(m);
      delta = 0;
      if (row >= 0) begin
        for (int k = 0; k < MaxSubEntries; k++) begin
          if (sub_clk_en[row*MaxSubEntries+k] && !sub_last[row*MaxSubEntries+k]) delta++;
          if (!sub_clk_en[row*MaxSubEntries+k] && sub_last[row*MaxSubEntries+k]) delta--;
        end
      end else begin
        if (clk_en[m] && !clk_last[m]) delta = 1;
        if (!clk_en[m] && clk_last[m]) delta = -1;
      end
      member = domains_of(m);
      if (delta != 0) begin
        for (int d = 0; d < NumDomains; d++) begin
          if (member[d]) begin
            step[d]    += delta * weight_of(m);
            touched[d] = 1'b1;
            if (row < 0 || delta > 0) charged_up[d] += delta * weight_of(m);
            if (row < 0 || delta < 0) charged_low[d] += delta * weight_of(m);
          end
        end
      end
    end

    for (int d = 0; d < NumDomains; d++) begin
      for (int i = WindowLength - 1; i > 0; i--) step_history[d][i] = step_history[d][i-1];
      step_history[d][0] = step[d];
      if (charged_up[d] > worst_up[d]) worst_up[d] = charged_up[d];
      if (-charged_low[d] > worst_down[d]) worst_down[d] = -charged_low[d];
      if (touched[d]) begin
        check(step[d] <= BudgetUp && -step[d] <= BudgetDown,
              $sformatf("domain %0d step %0d outside budgets +%0d and -%0d", d, step[d],
                        BudgetUp, BudgetDown));
        window = 0;
        for (int i = 0; i < WindowLength; i++) begin
          window += step_history[d][i];
          check(window <= WindowUp && -window <= WindowDown,
                $sformatf("domain %0d window of %0d cycles sums to %0d", d, i + 1, window));
        end
      end
    end
  endtask

  always @(negedge clk) begin
    #0.75;
    if (monitor_on) begin
      monitored_cycles++;
      check_known(!rst_n);
      if (rst_n) begin
        check_bus();
        check_budgets();
        for (int m = 0; m < NumModules; m++) check_gating(m);
      end
      clk_last       = clk_en;
      available_last = available;
      sub_last       = sub_clk_en;
    end
  end

  // ==========================================================================
  // APB4 transfers
  // ==========================================================================

  int access_cycle;

  // Setup phase in the current cycle, access phase in the next, bus idle
  // again in the one after
  task automatic apb(input bit write, input logic [AddrWidth-1:0] address,
                     input logic [DataWidth-1:0] wdata, input logic [DataWidth/8-1:0] strobe,
                     output logic [DataWidth-1:0] rdata, output logic error);
    paddr   = address;
    pwrite  = write;
    pwdata  = wdata;
    pstrb   = strobe;
    psel    = 1'b1;
    penable = 1'b0;
    tick();
    penable      = 1'b1;
    access_cycle = cycle;
    #0.5;
    rdata = prdata;
    error = pslverr;
    tick();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pstrb   = '0;
  endtask

  task automatic read_expect(input logic [AddrWidth-1:0] address,
                             input logic [DataWidth-1:0] expected, input bit expect_error,
                             input string name);
    logic [DataWidth-1:0] rdata;
    logic                 error;
    apb(1'b0, address, '0, '0, rdata, error);
    $display("  read %s at %h: %h, pslverr %b", name, address, rdata, error);
    check(rdata === expected && error === expect_error,
          $sformatf("%s read %h with pslverr %b, expected %h with pslverr %b", name, rdata,
                    error, expected, expect_error));
  endtask

  task automatic write_expect(input logic [AddrWidth-1:0] address,
                              input logic [DataWidth-1:0] value,
                              input logic [DataWidth/8-1:0] strobe, input bit expect_error,
                              input string name);
    logic [DataWidth-1:0] rdata;
    logic                 error;
    apb(1'b1, address, value, strobe, rdata, error);
    check(rdata === '0 && error === expect_error,
          $sformatf("%s write: prdata %h, pslverr %b, expected pslverr %b", name, rdata, error,
                    expect_error));
  endtask

  // ==========================================================================
  // Identification
  // ==========================================================================

  // Magic 0xBD, release 1.0, four domains and every optional unit built
  localparam logic [DataWidth-1:0] IdMask  = 32'hFFFF_FFFF;
  localparam logic [DataWidth-1:0] IdValue = 32'hBD10_0407;

  task automatic check_id();
    logic [DataWidth-1:0] rdata;
    logic                 error;
    apb(1'b0, IdAddr, '0, '0, rdata, error);
    $display("  read ID at %h: %h, pslverr %b", IdAddr, rdata, error);
    check((rdata & IdMask) === IdValue && error === 1'b0,
          $sformatf("ID read %h with pslverr %b, expected %h under mask %h", rdata, error,
                    IdValue, IdMask));
    write_expect(IdAddr, '1, '1, 1'b1, "ID");
  endtask

  // ==========================================================================
  // Gating helpers
  // ==========================================================================

  // Cycle in which the output bit first reads the value, or -1
  task automatic wait_for(input int m, input bit on, input bit clock, input int limit,
                          output int seen);
    seen = -1;
    for (int i = 0; i < limit && seen < 0; i++) begin
      tick();
      if ((clock ? clk_en[m] : available[m]) === on) seen = cycle;
    end
  endtask

  function automatic bit all_on();
    bit result;
    result = (clk_en === '1) && (available === '1);
    for (int r = 0; r < NumProgressive; r++) begin
      result &= sub_clk_en[r*MaxSubEntries+:MaxSubEntries] === (1 << sub_count_of_row(r)) - 1;
    end
    return result;
  endfunction

  function automatic bit all_off();
    return (clk_en === '0) && (available === '0) && (sub_clk_en === '0);
  endfunction

  // Only module m may be on
  task automatic check_alone(input int m, input string when);
    logic [NumModules-1:0] others;
    others    = '1;
    others[m] = 1'b0;
    check((clk_en & others) === '0 && (available & others) === '0,
          $sformatf("%s: clk_en_o %b, available_o %b beyond module %0d", when, clk_en, available,
                    m));
  endtask

  // Idle expiry in a + T lowers available_o in a + T + 1, and in an idle
  // domain the OFF grant in a + T + 3 lowers clk_en_o in a + T + 4.
  task automatic idle_off(input int m, input int last_wake, input string what);
    int fall_available;
    int fall_clock;
    wait_for(m, 1'b0, 1'b0, 3 * IdleThreshold, fall_available);
    check(clk_en[m] === 1'b1, $sformatf("%s: clk_en_o fell with available_o", what));
    wait_for(m, 1'b0, 1'b1, 20, fall_clock);
    $display("  %s: last wake %0d, available_o low %0d (expected %0d), clk_en_o low %0d (expected %0d)",
             what, last_wake, fall_available, last_wake + IdleThreshold + 1, fall_clock,
             last_wake + IdleThreshold + 4);
    check(fall_available == last_wake + IdleThreshold + 1,
          $sformatf("%s: available_o fell in %0d", what, fall_available));
    check(fall_clock == last_wake + IdleThreshold + 4,
          $sformatf("%s: clk_en_o fell in %0d", what, fall_clock));
    ticks(4);
    check(all_off(), $sformatf("%s: not every module off", what));
  endtask

  // ==========================================================================
  // Smoke test
  // ==========================================================================

  int                   rise_clock;
  int                   rise_available;
  int                   access_start;
  int                   access_last;
  int                   hint_cycle;
  int                   commit_cycle;
  int                   irq_rise;
  int                   wake_start;
  int                   wake_done;
  int                   release_cycle;
  int                   sleep_done;
  int                   first_grant_limit;
  int                   last_clock;
  int                   last_available;
  logic [DataWidth-1:0] rdata;
  logic                 error;

  task automatic test_smoke();
    // Identification, reset values, read-back and errors
    $display("netlist: registers");
    check_id();
    read_expect(AgingAddr, AgingReset, 1'b0, "AGING");
    read_expect(ModuleCfgAddr, ModuleCfgReset, 1'b0, "MODULE_CFG0");
    read_expect(Order0Addr, Order0Reset, 1'b0, "ORDER0 of domain 0");
    read_expect(Order1Addr, Order1Reset, 1'b0, "ORDER1 of domain 0");
    read_expect(Entry0Addr, Entry0Reset, 1'b0, "ENTRY0 of domain 0");
    read_expect(BudgetAddr, BudgetReset, 1'b0, "BUDGET of domain 0");
    read_expect(WindowAddr, WindowReset, 1'b0, "WINDOW of domain 0");
    read_expect(telemetry_base(0) + RampUpOffset, '0, 1'b0, "RAMP_UP of domain 0");
    write_expect(AgingAddr, 32'hFFFF_FF14, 4'b0001, 1'b0, "AGING");
    read_expect(AgingAddr, 32'h14, 1'b0, "AGING");
    write_expect(AgingAddr, 32'h0000_0099, 4'b0000, 1'b0, "AGING without strobes");
    read_expect(AgingAddr, 32'h14, 1'b0, "AGING");
    write_expect(AgingAddr, AgingReset, 4'b1111, 1'b0, "AGING");
    read_expect(AgingAddr, AgingReset, 1'b0, "AGING");
    read_expect(UnmappedAddr, '0, 1'b1, "unmapped word");
    read_expect(Shadow4Addr, '0, 1'b1, "DOMAIN_SHADOW of domain 4");

    // Commit of the unchanged set, with the DONE interrupt enabled
    $display("netlist: commit");
    write_expect(IrqEnableAddr, 32'h1, 4'b1111, 1'b0, "IRQ_ENABLE");
    write_expect(CtrlAddr, 32'h1, 4'b1111, 1'b0, "CTRL.COMMIT");
    commit_cycle = access_cycle;
    irq_allowed  = 1'b1;
    read_expect(StatusAddr, 32'h1, 1'b0, "STATUS while busy");
    irq_rise = -1;
    for (int i = 0; i < 20 && irq_rise < 0; i++) begin
      if (irq === 1'b1) irq_rise = cycle;
      else tick();
    end
    $display("  commit in %0d: irq_o %0d (expected %0d)", commit_cycle, irq_rise,
             commit_cycle + CommitIrqDelay);
    check(irq_rise == commit_cycle + CommitIrqDelay, $sformatf("commit: irq_o rose in %0d",
                                                               irq_rise));
    read_expect(ResultAddr, 32'h1, 1'b0, "COMMIT_RESULT");
    read_expect(StatusAddr, 32'h0, 1'b0, "STATUS after the swap");
    read_expect(IrqStatusAddr, 32'h1, 1'b0, "IRQ_STATUS");
    check(irq === 1'b1, "commit: irq_o fell before the clear");
    write_expect(IrqStatusAddr, 32'h1, 4'b1111, 1'b0, "IRQ_STATUS clear");
    check(irq === 1'b0, $sformatf("commit: irq_o %b in the cycle after the clear", irq));
    irq_allowed = 1'b0;
    write_expect(IrqEnableAddr, 32'h0, 4'b1111, 1'b0, "IRQ_ENABLE");
    read_expect(IrqStatusAddr, 32'h0, 1'b0, "IRQ_STATUS");
    ticks(5);

    // Wake by access: demand in a + 1 with a deglitch of 1, request in
    // a + 2, grant in a + 3, clock in a + 4, available after the settle time
    $display("netlist: wake module %0d by access", AccessModule);
    access[AccessModule] = 1'b1;
    access_start = cycle;
    wait_for(AccessModule, 1'b1, 1'b1, 20, rise_clock);
    wait_for(AccessModule, 1'b1, 1'b0, 20, rise_available);
    $display("  access from %0d: clk_en_o %0d (expected %0d), available_o %0d (expected %0d)",
             access_start, rise_clock, access_start + 4, rise_available,
             access_start + 4 + Settle);
    check(rise_clock == access_start + 4, $sformatf("access: clk_en_o rose in %0d", rise_clock));
    check(rise_available == access_start + 4 + Settle,
          $sformatf("access: available_o rose in %0d", rise_available));
    check_alone(AccessModule, "access, on");
    ticks(20);
    check(clk_en[AccessModule] === 1'b1 && available[AccessModule] === 1'b1,
          "access: module left ON while demanded");
    access[AccessModule] = 1'b0;
    access_last = cycle - 1;
    idle_off(AccessModule, access_last, "access");

    // Wake by hint in an idle domain: bypass accept in h, grant in h + 1,
    // clock in h + 2; the hint reloads the decay counter in h
    $display("netlist: wake module %0d by hint", HintModule);
    hint[HintModule] = 1'b1;
    hint_cycle = cycle;
    tick();
    hint[HintModule] = 1'b0;
    wait_for(HintModule, 1'b1, 1'b1, 20, rise_clock);
    wait_for(HintModule, 1'b1, 1'b0, 20, rise_available);
    $display("  hint in %0d: clk_en_o %0d (expected %0d), available_o %0d (expected %0d)",
             hint_cycle, rise_clock, hint_cycle + 2, rise_available, hint_cycle + 2 + Settle);
    check(rise_clock == hint_cycle + 2, $sformatf("hint: clk_en_o rose in %0d", rise_clock));
    check(rise_available == hint_cycle + 2 + Settle,
          $sformatf("hint: available_o rose in %0d", rise_available));
    check_alone(HintModule, "hint, on");
    idle_off(HintModule, hint_cycle, "hint");

    // Every module demanded at once. The first step of each is granted
    // within the bound of the interface, Section 7.12, with the other 18
    // modules ahead of it: request in w + 2, grant by w + 2 + T + 9 + 9 x 18,
    // clock one cycle later.
    $display("netlist: wake every module");
    reset_monitor_rises();
    access     = '1;
    wake_start = cycle;
    wake_done  = -1;
    first_grant_limit = wake_start + 2 + AgingThreshold + 9 + 9 * (NumModules - 1) + 1;
    while (wake_done < 0 && cycle < first_grant_limit + 200) begin
      tick();
      if (all_on()) wake_done = cycle;
    end
    last_clock     = -1;
    last_available = -1;
    for (int m = 0; m < NumModules; m++) begin
      check(clk_rise[m] >= 0 && clk_rise[m] <= first_grant_limit,
            $sformatf("wake all: module %0d first stepped up in %0d, bound %0d", m, clk_rise[m],
                      first_grant_limit));
      if (clk_rise[m] > last_clock) last_clock = clk_rise[m];
      if (available_rise[m] > last_available) last_available = available_rise[m];
    end
    check(wake_done >= 0, "wake all: not every module and sub-entry came on");
    $display("  demand from %0d: last first step %0d (bound %0d), every module available in %0d",
             wake_start, last_clock, first_grant_limit, last_available);

    // Held past the residency, then released together: every module parks
    // in r + T, and the clocks stop at the down budgets
    ticks(Residency + 2);
    check(all_on(), "wake all: a module left ON while demanded");
    access        = '0;
    release_cycle = cycle;
    sleep_done    = -1;
    while (sleep_done < 0 && cycle < release_cycle + IdleThreshold + 200) begin
      tick();
      if (all_off()) sleep_done = cycle;
    end
    check(sleep_done >= 0, "sleep all: not every module came off");
    for (int m = 0; m < NumModules; m++) begin
      check(available_fall[m] == release_cycle + IdleThreshold,
            $sformatf("sleep all: available_o[%0d] fell in %0d, expected %0d", m,
                      available_fall[m], release_cycle + IdleThreshold));
    end
    $display("  release in %0d: available_o low in %0d (expected %0d), every clock off in %0d",
             release_cycle, available_fall[0], release_cycle + IdleThreshold, sleep_done);

    // Telemetry against the steps seen at the ports
    $display("netlist: telemetry");
    ticks(3);
    for (int d = 0; d < NumDomains; d++) begin
      $display("  domain %0d: largest charged step up %0d, down %0d at the ports", d, worst_up[d],
               worst_down[d]);
      read_telemetry(d);
    end
  endtask

  // ==========================================================================
  // Floorplan test
  // ==========================================================================

  localparam logic [AddrWidth-1:0] DomainStride    = 12'h040;
  localparam logic [DataWidth-1:0] CtrlCommit      = 32'h1;
  localparam logic [DataWidth-1:0] CtrlClear       = 32'h2;
  localparam logic [DataWidth-1:0] CommitDone      = 32'h1;
  localparam logic [DataWidth-1:0] CodeNoDomain    = 32'h5;
  localparam int                   EntryWords      = NumEntries / 4;
  localparam int                   CommitPolls     = 8;
  localparam int                   StepLimit       = 80;

  // Every entry gets its own weight within the domain, so a ramp peak names
  // the entry that was charged. Modules 15 and 18 lie at entries 9 and 11,
  // so their weights of 10 and 12 still cover the 8 per sub-entry that the
  // port monitor charges, and no weight is above the fallback budget of 12.
  function automatic int test_weight(input int e);
    return e + 1;
  endfunction

  function automatic logic [7:0] entry_byte(input bit enable, input int weight);
    return {enable, 2'b00, 5'(weight)};
  endfunction

  function automatic logic [AddrWidth-1:0] entry_address(input int d, input int e);
    return Entry0Addr + AddrWidth'(d) * DomainStride + AddrWidth'(4 * (e / 4));
  endfunction

  // Reset set: every entry enabled at the default weight of its module
  function automatic logic [DataWidth-1:0] reset_entry_word(input int d, input int word);
    logic [DataWidth-1:0] value;
    for (int k = 0; k < 4; k++) begin
      value[8*k+:8] = entry_byte(1'b1, weight_of(module_at(d, 4 * word + k)));
    end
    return value;
  endfunction

  function automatic logic [DataWidth-1:0] test_entry_word(input int word);
    logic [DataWidth-1:0] value;
    for (int k = 0; k < 4; k++) value[8*k+:8] = entry_byte(1'b1, test_weight(4 * word + k));
    return value;
  endfunction

  function automatic logic [DataWidth-1:0] no_domain_result(input int m, input int d,
                                                            input int e);
    return (DataWidth'(m) << 16) | (DataWidth'(e) << 8) | (DataWidth'(d) << 4) | CodeNoDomain;
  endfunction

  // One byte lane of an ENTRY word, at the weight of the test
  task automatic set_entry(input int d, input int e, input bit enable);
    logic [DataWidth-1:0] value;
    value = DataWidth'(entry_byte(enable, test_weight(e))) << (8 * (e % 4));
    write_expect(entry_address(d, e), value, 4'(1 << (e % 4)), 1'b0,
                 $sformatf("ENTRY of domain %0d entry %0d", d, e));
  endtask

  // Commit, then STATUS polled until BUSY clears
  task automatic commit_expect(input logic [DataWidth-1:0] expected, input string what);
    logic [DataWidth-1:0] status;
    logic [DataWidth-1:0] result;
    logic                 error;
    write_expect(CtrlAddr, CtrlCommit, 4'b1111, 1'b0, "CTRL.COMMIT");
    status = 32'h1;
    for (int i = 0; i < CommitPolls && status[0] !== 1'b0; i++) begin
      apb(1'b0, StatusAddr, '0, '0, status, error);
    end
    apb(1'b0, ResultAddr, '0, '0, result, error);
    check(status[0] === 1'b0 && result === expected && error === 1'b0,
          $sformatf("%s: COMMIT_RESULT %h with pslverr %b, expected %h, STATUS %h", what, result,
                    error, expected, status));
  endtask

  // Validation code 5 of Section 11.4: with exactly the entries of module m
  // disabled the commit names m at its first entry, and with any one of
  // them enabled again the commit is accepted.
  task automatic check_module_entries(input int m);
    int    first_domain;
    string entries;
    first_domain = -1;
    entries      = "";
    for (int d = NumDomains - 1; d >= 0; d--) begin
      if (entry_of(m, d) >= 0) begin
        first_domain = d;
        entries      = {$sformatf(" %0d:%0d", d, entry_of(m, d)), entries};
        set_entry(d, entry_of(m, d), 1'b0);
      end
    end
    $display("  module %0d, entries (domain:entry)%s", m, entries);
    commit_expect(no_domain_result(m, first_domain, entry_of(m, first_domain)),
                  $sformatf("module %0d with every entry disabled", m));
    for (int d = 0; d < NumDomains; d++) begin
      if (entry_of(m, d) >= 0) begin
        set_entry(d, entry_of(m, d), 1'b1);
        commit_expect(CommitDone, $sformatf("module %0d enabled in domain %0d alone", m, d));
        set_entry(d, entry_of(m, d), 1'b0);
      end
    end
    for (int d = 0; d < NumDomains; d++) begin
      if (entry_of(m, d) >= 0) set_entry(d, entry_of(m, d), 1'b1);
    end
  endtask

  // Module m woken and put to sleep alone. Its entry in every domain it lies
  // in is charged the test weight up and down, also as a range for a
  // progressive module, and every other domain is charged nothing.
  task automatic check_charge(input int m);
    logic [DataWidth-1:0] ramp_up;
    logic [DataWidth-1:0] ramp_down;
    logic [DataWidth-1:0] expected;
    logic                 error;
    int                   seen;
    int                   off;
    string                text;

    write_expect(CtrlAddr, CtrlClear, 4'b1111, 1'b0, "CTRL.CLEAR");
    access[m] = 1'b1;
    wait_for(m, 1'b1, 1'b0, StepLimit, seen);
    check(seen >= 0, $sformatf("module %0d: available_o did not rise", m));
    check_alone(m, $sformatf("module %0d woken", m));
    access[m] = 1'b0;
    off = -1;
    for (int i = 0; i < StepLimit && off < 0; i++) begin
      tick();
      if (all_off()) off = cycle;
    end
    check(off >= 0, $sformatf("module %0d: did not come off", m));

    text = "";
    for (int d = 0; d < NumDomains; d++) begin
      read_ramps(d, ramp_up, ramp_down, error);
      expected = (entry_of(m, d) >= 0) ? DataWidth'(test_weight(entry_of(m, d))) : '0;
      text = {text, $sformatf(" %0d/%0d", ramp_up, ramp_down)};
      check(ramp_up === expected && ramp_down === expected && error === 1'b0,
            $sformatf("module %0d, domain %0d: RAMP_UP %0d, RAMP_DOWN %0d, expected %0d", m, d,
                      ramp_up, ramp_down, expected));
    end
    $display("  module %0d: on in %0d, off in %0d, RAMP_UP/RAMP_DOWN of domains 0 to 3:%s", m,
             seen, off, text);
  endtask

  task automatic test_floorplan();
    // Reset weights placed by the floorplan
    $display("netlist: entries at reset");
    for (int d = 0; d < NumDomains; d++) begin
      for (int i = 0; i < EntryWords; i++) begin
        read_expect(entry_address(d, 4 * i), reset_entry_word(d, i), 1'b0,
                    $sformatf("ENTRY%0d of domain %0d", i, d));
      end
    end

    // Test weights, read back and committed
    $display("netlist: test weights");
    for (int d = 0; d < NumDomains; d++) begin
      for (int i = 0; i < EntryWords; i++) begin
        write_expect(entry_address(d, 4 * i), test_entry_word(i), 4'b1111, 1'b0,
                     $sformatf("ENTRY%0d of domain %0d", i, d));
        read_expect(entry_address(d, 4 * i), test_entry_word(i), 1'b0,
                    $sformatf("ENTRY%0d of domain %0d", i, d));
      end
    end
    commit_expect(CommitDone, "test weights");

    $display("netlist: entries of each module by commit validation");
    for (int m = 0; m < NumModules; m++) check_module_entries(m);
    commit_expect(CommitDone, "every entry enabled again");

    $display("netlist: charge of each module by telemetry");
    for (int m = 0; m < NumModules; m++) check_charge(m);
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================

  initial begin
    cycle            = 0;
    errors           = 0;
    checks           = 0;
    unknown_cycles   = 0;
    first_unknown    = -1;
    monitored_cycles = 0;
    monitor_on       = 1'b0;
    irq_allowed      = 1'b0;
    rst_n            = 1'b0;
    access           = '0;
    hint             = '0;
    paddr            = '0;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    pwdata           = '0;
    pstrb            = '0;
    pprot            = '0;
    reset_monitor();

    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    cycle_limit = (test_name == "floorplan") ? FloorplanCycles : SmokeCycles;

    // Reset from unknown state
    $display("netlist: reset, test %s", test_name);
    tick();
    monitor_on = 1'b1;
    ticks(ResetCycles);
    rst_n = 1'b1;
    ticks(10);
    check(all_off(), "after reset: a module is on");

    if (test_name == "smoke") begin
      test_smoke();
    end else if (test_name == "floorplan") begin
      test_floorplan();
    end else begin
      $display("TEST FAILED: unknown test '%s'", test_name);
      $display("netlist: 0 passed, 1 failed");
      $finish;
    end

    ticks(5);
    check(all_off(), "end: a module is on");
    $display("netlist: %0d cycles monitored, %0d with an unknown output (first %0d)",
             monitored_cycles, unknown_cycles, first_unknown);
    $display("netlist: %0d checks, %0d failed", checks, errors);
    if (errors == 0) begin
      $display("netlist: 1 passed, 0 failed");
      $display("TEST PASSED");
    end else begin
      $display("netlist: 0 passed, 1 failed");
      $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

  task automatic reset_monitor_rises();
    for (int m = 0; m < NumModules; m++) begin
      clk_rise[m]       = -1;
      available_rise[m] = -1;
      available_fall[m] = -1;
      clk_fall[m]       = -1;
    end
  endtask

  function automatic logic [AddrWidth-1:0] telemetry_base(input int d);
    return TelemetryAddr + AddrWidth'(d) * TelemetryStride;
  endfunction

  // RAMP_UP and RAMP_DOWN of domain d, and pslverr of either read
  task automatic read_ramps(input int d, output logic [DataWidth-1:0] ramp_up,
                            output logic [DataWidth-1:0] ramp_down, output logic error);
    logic error_up;
    logic error_down;
    apb(1'b0, telemetry_base(d) + RampUpOffset, '0, '0, ramp_up, error_up);
    apb(1'b0, telemetry_base(d) + RampDownOffset, '0, '0, ramp_down, error_down);
    error = error_up | error_down;
  endtask

  // Peaks equal the worst steps seen, entries were denied, and no throttle
  task automatic read_telemetry(input int d);
    logic [DataWidth-1:0] denied;
    logic [DataWidth-1:0] throttled;
    logic [DataWidth-1:0] ramp_up;
    logic [DataWidth-1:0] ramp_down;
    logic                 error_any;
    logic                 error_one;
    logic [AddrWidth-1:0] base;
    base = telemetry_base(d);
    apb(1'b0, base + DeniedOffset, '0, '0, denied, error_one);
    error_any = error_one;
    apb(1'b0, base + ThrottleOffset, '0, '0, throttled, error_one);
    error_any |= error_one;
    read_ramps(d, ramp_up, ramp_down, error_one);
    error_any |= error_one;
    $display("  domain %0d: DENIED %0d, THROTTLE %0d, RAMP_UP %0d, RAMP_DOWN %0d", d, denied,
             throttled, ramp_up, ramp_down);
    check(error_any === 1'b0, $sformatf("telemetry of domain %0d: pslverr", d));
    check(ramp_up === DataWidth'(worst_up[d]) && ramp_down === DataWidth'(worst_down[d]),
          $sformatf("telemetry of domain %0d: RAMP_UP %0d, RAMP_DOWN %0d, ports %0d and %0d", d,
                    ramp_up, ramp_down, worst_up[d], worst_down[d]));
    check(worst_up[d] > 0 && worst_down[d] > 0,
          $sformatf("telemetry of domain %0d: no step seen", d));
    check(denied > 0, $sformatf("telemetry of domain %0d: DENIED %0d", d,
                                                 denied));
    check(throttled === '0, $sformatf("telemetry of domain %0d: THROTTLE %0d", d, throttled));
  endtask

endmodule
