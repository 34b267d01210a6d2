# adm_window.eqy : window history of the design against a mutant copy
#
# @GOLD@ and @GATE@ are replaced by dv/mutants/run.py with the design and
# the mutant copy. Every register keeps its name, so the proof is one
# combinational check per register input.

[gold]
read_slang -D SYNTHESIS -I @GOLD@/rtl @GOLD@/rtl/bdt_pkg.sv @GOLD@/rtl/bdt_adm_window.sv --top bdt_adm_window
prep -top bdt_adm_window

[gate]
read_slang -D SYNTHESIS -I @GATE@/rtl @GATE@/rtl/bdt_pkg.sv @GATE@/rtl/bdt_adm_window.sv --top bdt_adm_window
prep -top bdt_adm_window

[strategy sat]
use sat
depth 1
