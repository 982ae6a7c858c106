"""Top-level testbench for the Semnan last-level cache."""
