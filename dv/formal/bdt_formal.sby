# ============================================================================
# bdt_formal.sby : proofs at 4 domains, 6 entries, 11 modules
# ============================================================================

[tasks]
budget_tree_u0      queue     kind_one
budget_tree_u1      queue     kind_one
budget_tree_u2      queue     kind_one
budget_tree_u3      queue     kind_one
budget_tree_u4      queue     kind_one
budget_tree_u5      queue     kind_one
budget_tree_l0      queue     kind_one
budget_tree_l1      queue     kind_one
budget_tree_l2      queue     kind_one
budget_tree_l3      queue     kind_one
budget_tree_l4      queue     kind_one
budget_tree_l5      queue     kind_one
budget_tree_step    queue     kind_one
budget_sum_0        queue     kind_bw
budget_sum_1        queue     kind_bw
budget_sum_2        queue     kind_bw
budget_sum_3        queue     kind_bw
budget_sum_4        queue     kind_bw
budget_sum_5        queue     kind_bw
budget_sum_urgent   queue     kind_bw
budget_room_0       queue     kind_bw
budget_room_1       queue     kind_bw
budget_room_2       queue     kind_bw
budget_room_3       queue     kind_bw
budget_room_4       queue     kind_bw
budget_room_5       queue     kind_bw
budget_room_urgent  queue     kind_bw
budget_scan         queue     kind_bw
budget_order        engine    kind_short
budget_engine       engine    kind_bw2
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
aging_limit         p5        long
cover_safety        cover     hcov
cover_latency       cover     hcov
b2_first            b2        long
b2_last             b2        long
b2_aging            b2        long
b2_free             b2        long
b2_cover            b2        cover

[options]
pdr: mode prove
kind_short: mode prove
kind_short: depth 3
kind_one: mode prove
kind_one: depth 1
kind_bw: mode prove
kind_bw: depth 1
kind_bw2: mode prove
kind_bw2: depth 2
kind_two: mode prove
kind_two: depth 2
long: mode bmc
long: depth 61
cover: mode cover
cover_safety: depth 30
cover_latency: depth 30
b2_cover: depth 50
edges_cover: depth 30
multiclock off
timeout 1200

[engines]
pdr: abc pdr
kind_short: smtbmc yices
kind_one: smtbmc yices
kind_bw: smtbmc bitwuzla
kind_bw2: smtbmc bitwuzla
kind_two: smtbmc yices
long: abc bmc3
cover: smtbmc yices

[script]
budget_tree_u0:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=0
budget_tree_u1:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=1
budget_tree_u2:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=2
budget_tree_u3:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=3
budget_tree_u4:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=4
budget_tree_u5:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=5
budget_tree_l0:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=6
budget_tree_l1:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=7
budget_tree_l2:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=8
budget_tree_l3:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=9
budget_tree_l4:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=10
budget_tree_l5:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=11
budget_tree_step:   read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=12
budget_order:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=3
budget_sum_0:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=13 -G SIDE=2
budget_sum_1:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=14 -G SIDE=2
budget_sum_2:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=15 -G SIDE=2
budget_sum_3:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=16 -G SIDE=2
budget_sum_4:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=17 -G SIDE=2
budget_sum_5:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=18 -G SIDE=2
budget_sum_urgent:  read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=19 -G SIDE=2
budget_room_0:      read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=20 -G SIDE=2
budget_room_1:      read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=21 -G SIDE=2
budget_room_2:      read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=22 -G SIDE=2
budget_room_3:      read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=23 -G SIDE=2
budget_room_4:      read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=24 -G SIDE=2
budget_room_5:      read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=25 -G SIDE=2
budget_room_urgent: read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=26 -G SIDE=2
budget_scan:        read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_queue -G CHECK=27 -G SIDE=2
budget_engine:      read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_engine -G LEMMA=0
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
aging_limit:        read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=5 -G PROGRESSIVE=0 -G AGING_MIN=40 -G AGING_MAX=40
cover_latency:      read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=5 -G PROGRESSIVE=0 -G AGING_MAX=39 -G COVER=1
b2_first:           read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_b2 -G SHARED=0
b2_last:            read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_b2 -G SHARED=10
b2_aging:           read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_b2 -G SHARED=0 -G FREE_AGING=1
b2_free:            read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_b2 -G SHARED=0 -G LEVEL=0 -G FREE_ORDER=1 -G FREE_AGING=1
b2_cover:           read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_b2 -G SHARED=0 -G COVER=1
engine:             prep -top bdt_formal_engine
queue:              prep -top bdt_formal_queue
gates:              prep -top bdt_formal_gates
avail:              prep -top bdt_formal_avail
regs:               prep -top bdt_formal_regs
b2:                 prep -top bdt_formal_b2
budget:             prep -top bdt_formal_harness
requests:           prep -top bdt_formal_harness
step:               prep -top bdt_formal_harness
p5:                 prep -top bdt_formal_harness
hcov:               prep -top bdt_formal_harness
budget_engine:      flatten
budget_engine:      cutpoint -noscopeinfo w:*u_queue.over w:*u_queue.urgent_pass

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
bdt_formal_gates.sv
bdt_formal_queue.sv
bdt_formal_avail.sv
bdt_formal_regs.sv
