"""Unit tests of the arbor-dwt units, each on its own with a cocotb bench."""
