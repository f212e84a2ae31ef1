# Top-level testbench targets
include dv/tb/tb.mk
