"""Top-level cocotb tests of arbor_idwt and their pytest entry."""
