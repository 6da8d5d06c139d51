"""Unit tests of the arbor_idwt units, each on its own with a cocotb bench."""
