"""Top-level tests of arbor-dwt: cocotb testcases and their pytest wrapper."""
