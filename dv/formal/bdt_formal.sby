# ============================================================================
# bdt_formal.sby : admission proofs at 4 domains, 6 entries, 11 modules
# ============================================================================

[tasks]
budget_pdr      budget    pdr
budget_bmc      budget    bmc
edges_pdr       edges     pdr
available_pdr   available pdr
available_bmc   available bmc
requests_pdr    requests  pdr
step_pdr        step      pdr
step_bmc        step      bmc
latency_bmc     latency   long
latency_case    latency   long
cover_safety    cover
cover_latency   cover
b2_first        b2        long
b2_last         b2        long
b2_aging        b2        long
b2_free         b2        long
b2_cover        b2        cover

[options]
pdr: mode prove
bmc: mode bmc
budget_bmc: depth 12
available_bmc: depth 25
step_bmc: depth 20
long: mode bmc
long: depth 61
cover: mode cover
cover_safety: depth 30
cover_latency: depth 30
b2_cover: depth 50
multiclock off
timeout 1200

[engines]
pdr: abc pdr
bmc: smtbmc yices
long: abc bmc3
cover: smtbmc yices

[script]
budget:        read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=1
edges:         read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=2
available:     read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=3
requests:      read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=4
latency_bmc:   read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=5
latency_case:  read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=5 -G SHARED_CASE=1
step:          read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=6
cover_safety:  read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=0 -G COVER=1
cover_latency: read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_harness -G PROPERTY=5 -G COVER=1
b2_first:      read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_b2 -G SHARED=0
b2_last:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_b2 -G SHARED=10
b2_aging:      read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_b2 -G SHARED=0 -G FREE_AGING=1
b2_free:       read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_b2 -G SHARED=0 -G LEVEL=0 -G FREE_ORDER=1 -G FREE_AGING=1
b2_cover:      read_slang -D SYNTHESIS -D FORMAL -f bdt_formal.f --top bdt_formal_b2 -G SHARED=0 -G COVER=1
~b2:           prep -top bdt_formal_harness
b2:            prep -top bdt_formal_b2

[files]
../../rtl
bdt_formal.f
bdt_formal_dut.sv
bdt_formal_membership.sv
bdt_formal_cfg_check.sv
bdt_formal_shadow.sv
bdt_formal_harness.sv
bdt_formal_b2.sv
