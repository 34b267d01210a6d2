// ============================================================================
// bdt_netlist_tb.sv : smoke test of the layout-size gate netlist
// ============================================================================

`timescale 1ns / 1ps

module bdt_netlist_tb;

  // ==========================================================================
  // Layout size and reset configuration
  // ==========================================================================

  localparam int NumModules     = 19;
  localparam int NumDomains     = 4;
  localparam int NumProgressive = 2;
  localparam int MaxSubEntries  = 8;
  localparam int SensorWidth    = 8;
  localparam int ThrottleWidth  = 2;
  localparam int AddrWidth      = 12;
  localparam int DataWidth      = 32;
  localparam int SubWidth       = NumProgressive * MaxSubEntries;

  localparam int IdleThreshold  = 16;
  localparam int Settle         = 4;
  localparam int ResetCycles    = 5;
  localparam int CycleLimit     = 2000;

  // Magic, release 1.0, four domains and every optional unit built
  localparam logic [DataWidth-1:0] IdValue    = 32'hBD10_0407;
  localparam logic [AddrWidth-1:0] IdAddr     = 12'h000;
  localparam logic [AddrWidth-1:0] AgingAddr  = 12'h018;
  localparam logic [DataWidth-1:0] AgingReset = 32'd16;

  // Modules in domain 0 alone and in domain 1 alone
  localparam int AccessModule = 0;
  localparam int HintModule   = 1;

  // Sensor codes above the light threshold, changed every sample so that the
  // stuck check stays quiet
  localparam logic [SensorWidth-1:0] SensorHigh = 8'd162;
  localparam logic [SensorWidth-1:0] SensorLow  = 8'd158;

  // ==========================================================================
  // Netlist under test
  // ==========================================================================

  logic                                  clk;
  logic                                  rst_n;
  logic [NumModules-1:0]                 access;
  logic [NumModules-1:0]                 hint;
  wire  [NumModules-1:0]                 clk_en;
  wire  [SubWidth-1:0]                   sub_clk_en;
  wire  [NumModules-1:0]                 available;
  logic [NumDomains*SensorWidth-1:0]     sensor_code;
  logic [NumDomains-1:0]                 sensor_valid;
  logic [NumDomains-1:0]                 sensor_parity;
  wire  [NumDomains*ThrottleWidth-1:0]   throttle;
  logic [AddrWidth-1:0]                  paddr;
  logic                                  psel;
  logic                                  penable;
  logic                                  pwrite;
  logic [DataWidth-1:0]                  pwdata;
  logic [DataWidth/8-1:0]                pstrb;
  logic [2:0]                            pprot;
  wire  [DataWidth-1:0]                  prdata;
  wire                                   pready;
  wire                                   pslverr;
  wire                                   irq;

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
  // Clock, cycle count and watchdog
  // ==========================================================================

  int cycle;
  int errors;
  int checks;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Inputs change and outputs are sampled at the falling edge, so the value
  // seen with count c belongs to cycle c.
  task automatic tick();
    @(posedge clk);
    @(negedge clk);
    cycle++;
    if (cycle > CycleLimit) begin
      $display("FAIL: watchdog, %0d cycles", CycleLimit);
      $display("netlist: 0 passed, 1 failed");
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
      $display("FAIL cycle %0d: %s", cycle, what);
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
  // Known outputs
  // ==========================================================================

  // Icarus gives $isunknown of a concatenation as 1 even when every bit is
  // known, so unknown bits are found by the reduction XOR, which is x when
  // any bit is x or z.
  function automatic bit control_known();
    return (^{clk_en, sub_clk_en, available, throttle, pready, pslverr, irq}) !== 1'bx;
  endfunction

  function automatic string outputs();
    return $sformatf("clk_en_o %b, sub_clk_en_o %b, available_o %b, throttle_o %b, pready_o %b, pslverr_o %b, irq_o %b",
                     clk_en, sub_clk_en, available, throttle, pready, pslverr, irq);
  endfunction

  // Outside an access phase the read data and error are low
  task automatic check_idle_bus(input string when);
    check(control_known(), $sformatf("%s: a control output is unknown: %s", when, outputs()));
    check(pready === 1'b0 && pslverr === 1'b0 && prdata === '0,
          $sformatf("%s: pready %b, pslverr %b, prdata %h outside an access", when, pready,
                    pslverr, prdata));
    check(irq === 1'b0, $sformatf("%s: irq_o %b with every interrupt disabled", when, irq));
    check(throttle === '0, $sformatf("%s: throttle_o %h with the sensors above threshold", when,
                                     throttle));
  endtask

  // ==========================================================================
  // APB4 transfers
  // ==========================================================================

  task automatic apb(input bit write, input logic [AddrWidth-1:0] address,
                     input logic [DataWidth-1:0] wdata, output logic [DataWidth-1:0] rdata,
                     output logic error);
    paddr   = address;
    pwrite  = write;
    pwdata  = wdata;
    pstrb   = '1;
    psel    = 1'b1;
    penable = 1'b0;
    #0.5;
    check(pready === 1'b0 && pslverr === 1'b0 && prdata === '0,
          $sformatf("setup phase at %h: pready %b, pslverr %b, prdata %h", address, pready,
                    pslverr, prdata));
    tick();
    penable = 1'b1;
    #0.5;
    check(pready === 1'b1, $sformatf("access phase at %h: pready %b", address, pready));
    check((^{prdata, pslverr}) !== 1'bx,
          $sformatf("access phase at %h: prdata %h, pslverr %b", address, prdata, pslverr));
    rdata = prdata;
    error = pslverr;
    tick();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    #0.5;
    check_idle_bus("after a transfer");
  endtask

  task automatic read_expect(input logic [AddrWidth-1:0] address,
                             input logic [DataWidth-1:0] expected, input string name);
    logic [DataWidth-1:0] rdata;
    logic                 error;
    apb(1'b0, address, '0, rdata, error);
    $display("  read %s at %h: %h, pslverr %b", name, address, rdata, error);
    check(rdata === expected && error === 1'b0,
          $sformatf("%s read %h with pslverr %b, expected %h", name, rdata, error, expected));
  endtask

  task automatic write_expect(input logic [AddrWidth-1:0] address,
                              input logic [DataWidth-1:0] value, input string name);
    logic [DataWidth-1:0] rdata;
    logic                 error;
    apb(1'b1, address, value, rdata, error);
    check(rdata === '0 && error === 1'b0,
          $sformatf("%s write: prdata %h, pslverr %b", name, rdata, error));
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

  // Every other module stays OFF, and available never leads the clock
  task automatic check_others(input int m, input string when);
    logic [NumModules-1:0] others;
    others    = '1;
    others[m] = 1'b0;
    check(control_known(), $sformatf("%s: a control output is unknown: %s", when, outputs()));
    check((clk_en & others) === '0 && (available & others) === '0,
          $sformatf("%s: clk_en_o %b, available_o %b beyond module %0d", when, clk_en, available,
                    m));
    check((available & ~clk_en) === '0,
          $sformatf("%s: available_o %b without clk_en_o %b", when, available, clk_en));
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
    ticks(10);
    check_others(m, $sformatf("%s, back off", what));
    check(clk_en[m] === 1'b0 && available[m] === 1'b0,
          $sformatf("%s: module %0d not off", what, m));
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  int                   rise_clock;
  int                   rise_available;
  int                   access_start;
  int                   access_last;
  int                   hint_cycle;
  logic [DataWidth-1:0] rdata;
  logic                 error;

  initial begin
    cycle   = 0;
    errors  = 0;
    checks  = 0;
    rst_n   = 1'b0;
    access  = '0;
    hint    = '0;
    paddr   = '0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;

    // Reset from unknown state
    $display("netlist: reset");
    #0.5;
    ticks(ResetCycles);
    check_idle_bus("in reset");
    check(clk_en === '0 && sub_clk_en === '0 && available === '0,
          $sformatf("in reset: clk_en_o %b, sub_clk_en_o %b, available_o %b", clk_en, sub_clk_en,
                    available));
    rst_n = 1'b1;
    for (int i = 0; i < 10; i++) begin
      tick();
      check_idle_bus("after reset");
      check_others(AccessModule, "after reset");
      check(clk_en[AccessModule] === 1'b0, "after reset: a clock enable is set");
    end

    // Identification and a read-write register
    $display("netlist: registers");
    read_expect(IdAddr, IdValue, "ID");
    read_expect(AgingAddr, AgingReset, "AGING");
    write_expect(AgingAddr, 32'd20, "AGING");
    read_expect(AgingAddr, 32'd20, "AGING");
    write_expect(AgingAddr, AgingReset, "AGING");
    apb(1'b1, IdAddr, '1, rdata, error);
    check(error === 1'b1, $sformatf("write to ID: pslverr %b", error));
    ticks(5);

    // Wake by access: demand in a + 1 with a deglitch of 1, request in
    // a + 2, grant in a + 3, clock in a + 4, available after the settle time
    $display("netlist: wake module %0d by access", AccessModule);
    access[AccessModule] = 1'b1;
    access_start = cycle;
    wait_for(AccessModule, 1'b1, 1'b1, 20, rise_clock);
    check(available[AccessModule] === 1'b0, "access: available_o rose with clk_en_o");
    wait_for(AccessModule, 1'b1, 1'b0, 20, rise_available);
    $display("  access from %0d: clk_en_o %0d (expected %0d), available_o %0d (expected %0d)",
             access_start, rise_clock, access_start + 4, rise_available,
             rise_clock + Settle);
    check(rise_clock == access_start + 4, $sformatf("access: clk_en_o rose in %0d", rise_clock));
    check(rise_available == rise_clock + Settle,
          $sformatf("access: available_o rose in %0d", rise_available));
    check_others(AccessModule, "access, on");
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
    check(clk_en[HintModule] === 1'b0, "hint: clk_en_o rose in the hint cycle");
    wait_for(HintModule, 1'b1, 1'b1, 20, rise_clock);
    wait_for(HintModule, 1'b1, 1'b0, 20, rise_available);
    $display("  hint in %0d: clk_en_o %0d (expected %0d), available_o %0d (expected %0d)",
             hint_cycle, rise_clock, hint_cycle + 2, rise_available, hint_cycle + 2 + Settle);
    check(rise_clock == hint_cycle + 2, $sformatf("hint: clk_en_o rose in %0d", rise_clock));
    check(rise_available == rise_clock + Settle,
          $sformatf("hint: available_o rose in %0d", rise_available));
    check_others(HintModule, "hint, on");
    idle_off(HintModule, hint_cycle, "hint");

    ticks(5);
    check_idle_bus("end");
    $display("netlist: %0d checks, %0d failed", checks, errors);
    if (errors == 0) $display("netlist: 1 passed, 0 failed");
    else $display("netlist: 0 passed, 1 failed");
    $finish;
  end

endmodule
