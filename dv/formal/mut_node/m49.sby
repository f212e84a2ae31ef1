# ============================================================================
# m49.sby : cfy_node against mutant m49, first_pending_q set at start
# ============================================================================

# The mutant is made in the work folder from its row of the mutation table,
# as run.py makes it. The lemma task proves by induction, at the full
# capacity, that the mutated register reaches nothing but the first-chunk
# flag, which agrees in both copies. The miter task compares every output
# and every register that the mutated one reaches, from reset to depth 7,
# at the reduced capacity.

[tasks]
lemma
miter

[options]
lemma: mode prove
lemma: depth 2
miter: mode bmc
miter: depth 7
multiclock off

[engines]
smtbmc bitwuzla

[script]
!python3 mutant_src.py mutants.tsv m49 cfy_node.sv cfy_node_mutant.sv
lemma: read_slang -I include --top cfy_node_m49_fv cfy_pkg.sv cfy_node_sum.sv cfy_node_search.sv cfy_node_stage.sv cfy_node.sv cfy_node_mutant.sv cfy_node_m49_fv.sv
miter: read_slang -I include -DCFY_REDUCED -DCFY_MITER_OUTPUTS --top cfy_node_m49_fv cfy_pkg.sv cfy_node_sum.sv cfy_node_search.sv cfy_node_stage.sv cfy_node.sv cfy_node_mutant.sv cfy_node_m49_fv.sv
prep -flatten -top cfy_node_m49_fv
miter: setundef -zero -init
opt -full

[files]
include/cfy_assert.svh ../../../rtl/include/cfy_assert.svh
cfy_pkg.sv ../../../rtl/pkg/cfy_pkg.sv
cfy_node_sum.sv ../../../rtl/core/cfy_node_sum.sv
cfy_node_search.sv ../../../rtl/core/cfy_node_search.sv
cfy_node_stage.sv ../../../rtl/core/cfy_node_stage.sv
cfy_node.sv ../../../rtl/core/cfy_node.sv
cfy_node_m49_fv.sv
mutants.tsv ../../mutants/mutants.tsv
mutant_src.py ../../mutants/mutant_src.py
draw.py ../../mutants/draw.py
