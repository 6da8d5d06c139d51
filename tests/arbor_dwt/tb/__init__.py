"""Testbench components of the arbor-dwt top level: APB registers, pixel source,
coefficient sink, port monitor, scoreboard and the environment that joins them."""
