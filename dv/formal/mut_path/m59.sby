# ============================================================================
# m59.sby : cfy_path against mutant m59, node_psum_written_q reset to one
# ============================================================================

# The mutant is made in the work folder from its row of the mutation table,
# as run.py makes it. The lemma task proves by induction, at the full
# capacity, that the mutated register agrees in both copies from the second
# cycle after reset and that its readers agree in every cycle. The miter
# task compares every output from reset to depth 6 at the reduced capacity.

[tasks]
lemma
miter

[options]
lemma: mode prove
lemma: depth 2
miter: mode bmc
miter: depth 6
multiclock off

[engines]
smtbmc bitwuzla

[script]
!python3 mutant_src.py mutants.tsv m59 cfy_path.sv cfy_path_mutant.sv
lemma: read_slang -I include --top cfy_path_m59_fv cfy_pkg.sv cfy_fifo.sv cfy_ram_1r1w.sv cfy_ptr.sv cfy_psum.sv cfy_trace.sv cfy_path.sv cfy_path_mutant.sv cfy_path_m59_fv.sv
miter: read_slang -I include -DCFY_REDUCED -DCFY_MITER_OUTPUTS --top cfy_path_m59_fv cfy_pkg.sv cfy_fifo.sv cfy_ram_1r1w.sv cfy_ptr.sv cfy_psum.sv cfy_trace.sv cfy_path.sv cfy_path_mutant.sv cfy_path_m59_fv.sv
prep -flatten -top cfy_path_m59_fv
miter: setundef -zero -init


[files]
include/cfy_assert.svh ../../../rtl/include/cfy_assert.svh
cfy_pkg.sv ../../../rtl/pkg/cfy_pkg.sv
cfy_fifo.sv ../../../rtl/common/cfy_fifo.sv
cfy_ram_1r1w.sv ../../../rtl/common/cfy_ram_1r1w.sv
cfy_ptr.sv ../../../rtl/core/cfy_ptr.sv
cfy_psum.sv ../../../rtl/core/cfy_psum.sv
cfy_trace.sv ../../../rtl/core/cfy_trace.sv
cfy_path.sv ../../../rtl/core/cfy_path.sv
cfy_path_m59_fv.sv
mutants.tsv ../../mutants/mutants.tsv
mutant_src.py ../../mutants/mutant_src.py
draw.py ../../mutants/draw.py
