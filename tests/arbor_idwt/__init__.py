"""Tests of the arbor_idwt inverse 5/3 block: model, unit, top-level and round-trip tests."""
