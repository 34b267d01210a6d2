# adm_queue.eqy : admission queue of the design against a mutant copy
#
# @GOLD@ and @GATE@ are replaced by dv/mutants/run.py with the design and
# the mutant copy. The queue is flattened with its scan, prefix networks
# and carry-save trees at the shipped size of twelve entries. Every register
# keeps its name, so the proof is one combinational check per register
# input and output.

[gold]
read_slang -D SYNTHESIS -I @GOLD@/rtl @GOLD@/rtl/bdt_pkg.sv @GOLD@/rtl/bdt_adm_prefix.sv @GOLD@/rtl/bdt_adm_csa_tree.sv @GOLD@/rtl/bdt_adm_scan.sv @GOLD@/rtl/bdt_adm_queue.sv --top bdt_adm_queue
prep -top bdt_adm_queue
flatten
opt_clean

[gate]
read_slang -D SYNTHESIS -I @GATE@/rtl @GATE@/rtl/bdt_pkg.sv @GATE@/rtl/bdt_adm_prefix.sv @GATE@/rtl/bdt_adm_csa_tree.sv @GATE@/rtl/bdt_adm_scan.sv @GATE@/rtl/bdt_adm_queue.sv --top bdt_adm_queue
prep -top bdt_adm_queue
flatten
opt_clean

[strategy sat]
use sat
depth 1
