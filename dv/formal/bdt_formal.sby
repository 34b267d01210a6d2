# ============================================================================
# bdt_formal.sby : proofs at 4 domains, 6 entries, 11 modules
# ============================================================================

[tasks]
budget_prefix       queue     kind_bw
budget_trees        queue     kind_one
budget_gather       queue     kind_bw
budget_sums         queue     kind_bw
budget_rooms        queue     kind_bw
budget_trees_range  queue     kind_one
budget_rooms_range  queue     kind_bw
budget_check_0      queue     kind_bw
budget_check_1      queue     kind_bw
budget_check_2      queue     kind_bw
budget_check_3      queue     kind_bw
budget_check_4      queue     kind_bw
budget_check_5      queue     kind_bw
budget_check_6      queue     kind_bw
budget_check_7      queue     kind_bw
budget_check_8      queue     kind_bw
budget_check_9      queue     kind_bw
budget_check_10     queue     kind_bw
budget_check_11     queue     kind_bw
budget_check_urgent queue     kind_bw
budget_first        queue     kind_bw
budget_head         queue     kind_bw
budget_rotation     queue     kind_two
budget_masked_0     queue     kind_bw
budget_masked_1     queue     kind_bw
budget_masked_2     queue     kind_bw
budget_masked_3     queue     kind_bw
budget_masked_4     queue     kind_bw
budget_masked_5     queue     kind_bw
budget_masked_6     queue     kind_bw
budget_masked_7     queue     kind_bw
budget_masked_8     queue     kind_bw
budget_masked_9     queue     kind_bw
budget_masked_10    queue     kind_bw
budget_masked_11    queue     kind_bw
budget_scan_certain queue     kind_bw
budget_scan_shared  queue     kind_bw
budget_scan_none    queue     kind_bw
budget_scan_urgent  queue     kind_bw
budget_ports        port      kind_bw
budget_ports_scan   port      kind_bw
budget_order        engine    kind_short
budget_window_0     engine    kind_bw
budget_window_1     engine    kind_bw
budget_window_2     engine    kind_bw
budget_window_3     engine    kind_bw
budget_fit_0        engine    kind_bw
budget_fit_1        engine    kind_bw
budget_fit_2        engine    kind_bw
budget_fit_3        engine    kind_bw
budget_fit_up_0     engine    kind_bw
budget_fit_down_0   engine    kind_bw
budget_fit_up_1     engine    kind_bw
budget_fit_down_1   engine    kind_bw
budget_fit_up_2     engine    kind_bw
budget_fit_down_2   engine    kind_bw
budget_fit_up_3     engine    kind_bw
budget_fit_down_3   engine    kind_bw
budget_fit_cover_0  engine    kind_bw
budget_fit_cover_1  engine    kind_bw
budget_fit_cover_2  engine    kind_bw
budget_fit_cover_3  engine    kind_bw
budget_grant_0      engine    kind_bw
budget_grant_1      engine    kind_bw
budget_grant_2      engine    kind_bw
budget_grant_3      engine    kind_bw
budget_engine_0     engine    kind_bw
budget_engine_1     engine    kind_bw
budget_engine_2     engine    kind_bw
budget_engine_3     engine    kind_bw
budget              budget    kind_two
edges_avail         avail     pdr
edges_free          avail     pdr
edges_cover         avail     cover
count_range         regs      pdr
available           gates     kind_short
requests_grant      requests  pdr
requests_open       requests  pdr
requests_kept       requests  pdr
step                step      kind_short
latency             p5        long
latency_case        p5        long
latency_pair        p5        long
aging_limit         p5        cover
latency_protocol    protocol  pdr
latency_urgent      urgent    kind_bw
latency_bound       bound     kind_two
latency_bound_pdr   bound     pdr
latency_zero        zero      long
cover_safety        cover     hcov
cover_latency       cover     hcov
b2_first            b2        long
b2_last             b2        long
b2_aging            b2        long
b2_free             b2e       long
b2_protocol         b2        pdr
b2_cover            b2        cover

[options]
pdr: mode prove
kind_short: mode prove
kind_short: depth 3
kind_one: mode prove
kind_one: depth 1
kind_bw: mode prove
kind_bw: depth 1
kind_two: mode prove
kind_two: depth 2
long: mode bmc
long: depth 61
latency_zero: depth 58
cover: mode cover
cover_safety: depth 30
cover_latency: depth 30
aging_limit: depth 56
b2_cover: depth 50
edges_cover: depth 30
multiclock off
timeout 1200
b2_free: timeout 3600
latency_bound_pdr: timeout 5100

[engines]
pdr: abc pdr
kind_short: smtbmc yices
kind_one: smtbmc yices
kind_bw: smtbmc bitwuzla
kind_two: smtbmc yices
long: abc bmc3
cover: smtbmc yices

[script]
budget_prefix:      read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=0
budget_trees:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=1
budget_gather:      read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=2
budget_sums:        read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=11
budget_rooms:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=3
budget_trees_range: read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=1 -G PROGRESSIVE=38
budget_rooms_range: read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=3 -G PROGRESSIVE=38
budget_check_0:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=4 -G SLOT=0
budget_check_1:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=4 -G SLOT=1
budget_check_2:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=4 -G SLOT=2
budget_check_3:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=4 -G SLOT=3
budget_check_4:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=4 -G SLOT=4
budget_check_5:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=4 -G SLOT=5
budget_check_6:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=4 -G SLOT=6
budget_check_7:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=4 -G SLOT=7
budget_check_8:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=4 -G SLOT=8
budget_check_9:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=4 -G SLOT=9
budget_check_10:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=4 -G SLOT=10
budget_check_11:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=4 -G SLOT=11
budget_check_urgent: read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=5
budget_first:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=6
budget_head:        read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=7
budget_rotation:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=10
budget_masked_0:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=8 -G SLOT=0
budget_masked_1:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=8 -G SLOT=1
budget_masked_2:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=8 -G SLOT=2
budget_masked_3:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=8 -G SLOT=3
budget_masked_4:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=8 -G SLOT=4
budget_masked_5:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=8 -G SLOT=5
budget_masked_6:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=8 -G SLOT=6
budget_masked_7:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=8 -G SLOT=7
budget_masked_8:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=8 -G SLOT=8
budget_masked_9:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=8 -G SLOT=9
budget_masked_10:   read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=8 -G SLOT=10
budget_masked_11:   read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=8 -G SLOT=11
budget_scan_certain: read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=9 -G CASE=0
budget_scan_shared: read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=9 -G CASE=1
budget_scan_none:   read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=9 -G CASE=2
budget_scan_urgent: read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=9 -G CASE=3
latency_protocol:   read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=7
latency_urgent:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_urgent
latency_bound:      read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_latency -G AGING_MAX=39 -G RESTATED=1 -G INVARIANTS=1 -G SCAN_LEMMA=1
latency_bound_pdr:  read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_latency -G AGING_MAX=39 -G RESTATED=1 -G INVARIANTS=1 -G SCAN_LEMMA=1
latency_zero:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_latency -G AGING_MIN=0 -G AGING_MAX=0 -G ZERO_CASE=1 -G PROGRESSIVE=0 -G FALLBACK=0
budget_ports:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue_port
budget_ports_scan:  read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue_port -G SCAN=1
budget_order:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=3 -G DOMAIN=4
budget_window_0:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=1 -G DOMAIN=0
budget_window_1:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=1 -G DOMAIN=1
budget_window_2:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=1 -G DOMAIN=2
budget_window_3:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=1 -G DOMAIN=3
budget_fit_0:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=2 -G DOMAIN=0
budget_fit_1:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=2 -G DOMAIN=1
budget_fit_2:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=2 -G DOMAIN=2
budget_fit_3:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=2 -G DOMAIN=3
budget_fit_up_0:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=5 -G DOMAIN=0 -G SIDE=0
budget_fit_down_0:  read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=5 -G DOMAIN=0 -G SIDE=1
budget_fit_up_1:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=5 -G DOMAIN=1 -G SIDE=0
budget_fit_down_1:  read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=5 -G DOMAIN=1 -G SIDE=1
budget_fit_up_2:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=5 -G DOMAIN=2 -G SIDE=0
budget_fit_down_2:  read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=5 -G DOMAIN=2 -G SIDE=1
budget_fit_up_3:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=5 -G DOMAIN=3 -G SIDE=0
budget_fit_down_3:  read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=5 -G DOMAIN=3 -G SIDE=1
budget_fit_cover_0: read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=6 -G DOMAIN=0
budget_fit_cover_1: read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=6 -G DOMAIN=1
budget_fit_cover_2: read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=6 -G DOMAIN=2
budget_fit_cover_3: read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=6 -G DOMAIN=3
budget_grant_0:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=4 -G DOMAIN=0
budget_grant_1:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=4 -G DOMAIN=1
budget_grant_2:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=4 -G DOMAIN=2
budget_grant_3:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=4 -G DOMAIN=3
budget_engine_0:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=0 -G DOMAIN=0
budget_engine_1:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=0 -G DOMAIN=1
budget_engine_2:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=0 -G DOMAIN=2
budget_engine_3:    read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=0 -G DOMAIN=3
budget:             read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=1 -G ASSUME_EDGES=1 -G ASSUME_STEP=1 -G ASSUME_ENGINE=1
edges_avail:        read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_avail
edges_free:         read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_avail -G ENGINE_RULES=0 -G COUNT_RANGE=0
edges_cover:        read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_avail -G COVER=1
count_range:        read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_regs
gates:              read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_gates
requests_grant:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=4 -G REQUESTS=99
requests_open:      read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=4 -G REQUESTS=4
requests_kept:      read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=4 -G REQUESTS=152
step:               read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=6 -G ASSUME_EDGES=1
latency:            read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=5 -G PROGRESSIVE=0 -G AGING_MAX=39
latency_case:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=5 -G PROGRESSIVE=0 -G AGING_MAX=39 -G SHARED_CASE=1
cover_safety:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=0 -G COVER=1
latency_pair:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=5 -G PROGRESSIVE=0 -G AGING_MIN=39 -G AGING_MAX=39 -G STARVE_CASE=1
aging_limit:        read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=5 -G PROGRESSIVE=0 -G AGING_MIN=40 -G AGING_MAX=40 -G STARVE_CASE=1 -G COVER=1
cover_latency:      read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=5 -G PROGRESSIVE=0 -G AGING_MAX=39 -G COVER=1
b2_first:           read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_b2 -G SHARED=0
b2_last:            read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_b2 -G SHARED=10
b2_aging:           read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_b2 -G SHARED=0 -G FREE_AGING=1
b2_free:            read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_b2_engine -G SHARED=0 -G LEVEL=0 -G FREE_ORDER=1 -G FREE_AGING=1 -G SCHEDULE=1
b2_protocol:        read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_b2 -G SHARED=0 -G LEVEL=0 -G FREE_ORDER=1 -G FREE_AGING=1 -G PROTOCOL=1
b2_cover:           read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_b2 -G SHARED=0 -G COVER=1
engine:             hierarchy -top bdt_formal_engine
engine:             cutpoint -noscopeinfo w:*u_queue.accept_o w:*u_queue.step_upper_pair_o w:*u_queue.step_lower_pair_o w:*u_queue.step_upper_o w:*u_queue.step_lower_o w:*u_queue.urgent_o w:*u_queue.requested_o w:*u_queue.accepted_o w:*u_queue.denied_o
engine:             prep -top bdt_formal_engine
port:               prep -top bdt_formal_queue_port
queue:              prep -top bdt_formal_queue
gates:              prep -top bdt_formal_gates
avail:              prep -top bdt_formal_avail
regs:               prep -top bdt_formal_regs
b2:                 prep -top bdt_formal_b2
b2e:                prep -top bdt_formal_b2_engine
protocol:           prep -top bdt_formal_harness
urgent:             prep -top bdt_formal_urgent
bound:              prep -top bdt_formal_latency
zero:               prep -top bdt_formal_latency
budget:             prep -top bdt_formal_harness
requests:           prep -top bdt_formal_harness
step:               prep -top bdt_formal_harness
p5:                 prep -top bdt_formal_harness
hcov:               prep -top bdt_formal_harness
latency_bound:      flatten
latency_bound:      cutpoint -noscopeinfo w:*u_queue.accept_d
latency_bound_pdr:  flatten
latency_bound_pdr:  cutpoint -noscopeinfo w:*u_queue.accept_d
budget_first:       flatten
budget_first:       cutpoint -noscopeinfo w:*u_scan.slot_over
budget_head:        flatten
budget_head:        cutpoint -noscopeinfo w:*u_scan.slot_over
budget_check_0:      flatten
budget_check_0:      cutpoint -noscopeinfo w:*u_scan.certain_sum w:*u_scan.shared_up_sum w:*u_scan.shared_down_sum w:*u_scan.certain_total w:*u_scan.step_upper_pair w:*u_scan.step_lower_pair
budget_check_1:      flatten
budget_check_1:      cutpoint -noscopeinfo w:*u_scan.certain_sum w:*u_scan.shared_up_sum w:*u_scan.shared_down_sum w:*u_scan.certain_total w:*u_scan.step_upper_pair w:*u_scan.step_lower_pair
budget_check_2:      flatten
budget_check_2:      cutpoint -noscopeinfo w:*u_scan.certain_sum w:*u_scan.shared_up_sum w:*u_scan.shared_down_sum w:*u_scan.certain_total w:*u_scan.step_upper_pair w:*u_scan.step_lower_pair
budget_check_3:      flatten
budget_check_3:      cutpoint -noscopeinfo w:*u_scan.certain_sum w:*u_scan.shared_up_sum w:*u_scan.shared_down_sum w:*u_scan.certain_total w:*u_scan.step_upper_pair w:*u_scan.step_lower_pair
budget_check_4:      flatten
budget_check_4:      cutpoint -noscopeinfo w:*u_scan.certain_sum w:*u_scan.shared_up_sum w:*u_scan.shared_down_sum w:*u_scan.certain_total w:*u_scan.step_upper_pair w:*u_scan.step_lower_pair
budget_check_5:      flatten
budget_check_5:      cutpoint -noscopeinfo w:*u_scan.certain_sum w:*u_scan.shared_up_sum w:*u_scan.shared_down_sum w:*u_scan.certain_total w:*u_scan.step_upper_pair w:*u_scan.step_lower_pair
budget_check_6:      flatten
budget_check_6:      cutpoint -noscopeinfo w:*u_scan.certain_sum w:*u_scan.shared_up_sum w:*u_scan.shared_down_sum w:*u_scan.certain_total w:*u_scan.step_upper_pair w:*u_scan.step_lower_pair
budget_check_7:      flatten
budget_check_7:      cutpoint -noscopeinfo w:*u_scan.certain_sum w:*u_scan.shared_up_sum w:*u_scan.shared_down_sum w:*u_scan.certain_total w:*u_scan.step_upper_pair w:*u_scan.step_lower_pair
budget_check_8:      flatten
budget_check_8:      cutpoint -noscopeinfo w:*u_scan.certain_sum w:*u_scan.shared_up_sum w:*u_scan.shared_down_sum w:*u_scan.certain_total w:*u_scan.step_upper_pair w:*u_scan.step_lower_pair
budget_check_9:      flatten
budget_check_9:      cutpoint -noscopeinfo w:*u_scan.certain_sum w:*u_scan.shared_up_sum w:*u_scan.shared_down_sum w:*u_scan.certain_total w:*u_scan.step_upper_pair w:*u_scan.step_lower_pair
budget_check_10:     flatten
budget_check_10:     cutpoint -noscopeinfo w:*u_scan.certain_sum w:*u_scan.shared_up_sum w:*u_scan.shared_down_sum w:*u_scan.certain_total w:*u_scan.step_upper_pair w:*u_scan.step_lower_pair
budget_check_11:     flatten
budget_check_11:     cutpoint -noscopeinfo w:*u_scan.certain_sum w:*u_scan.shared_up_sum w:*u_scan.shared_down_sum w:*u_scan.certain_total w:*u_scan.step_upper_pair w:*u_scan.step_lower_pair
budget_rotation:    flatten
budget_rotation:    cutpoint -noscopeinfo w:*u_scan.slot_over w:*u_scan.urgent_pass

[files]
../../rtl
bdt_formal.f
bdt_formal_pkg.sv
bdt_formal_dut.sv
bdt_formal_membership.sv
bdt_formal_cfg_check.sv
bdt_formal_shadow.sv
bdt_formal_window.sv
bdt_formal_harness.sv
bdt_formal_b2.sv
bdt_formal_engine.sv
bdt_formal_queue_check.sv
bdt_formal_queue_port.sv
bdt_formal_gates.sv
bdt_formal_scan_check.sv
bdt_formal_queue.sv
bdt_formal_avail.sv
bdt_formal_regs.sv
bdt_formal_latency.sv
bdt_formal_urgent.sv
bdt_formal_b2_engine.sv
