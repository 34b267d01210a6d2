# gate_fsm.eqy : gating state machine of the design against a mutant copy
#
# @GOLD@ and @GATE@ are replaced by dv/mutants/run.py with the design and
# the mutant copy. The state registers are left unmatched, so the whole
# state machine is one sequential partition proved from reset by PDR.

[gold]
read_slang -D SYNTHESIS -I @GOLD@/rtl @GOLD@/rtl/bdt_pkg.sv @GOLD@/rtl/bdt_gate_fsm.sv @GOLD@/dv/mutants/eqy/bdt_gate_fsm_eq.sv --top bdt_gate_fsm_eq
prep -top bdt_gate_fsm_eq
flatten
opt_clean

[gate]
read_slang -D SYNTHESIS -I @GATE@/rtl @GATE@/rtl/bdt_pkg.sv @GATE@/rtl/bdt_gate_fsm.sv @GOLD@/dv/mutants/eqy/bdt_gate_fsm_eq.sv --top bdt_gate_fsm_eq
prep -top bdt_gate_fsm_eq
flatten
opt_clean

[match *]
gold-nomatch u_fsm.*

[strategy pdr]
use sby
engine abc pdr
