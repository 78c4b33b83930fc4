# Shared top-level testbench
