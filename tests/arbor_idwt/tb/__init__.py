"""Testbench components of the arbor_idwt top level: APB registers, coefficient
beat source, pixel sink, port monitor, scoreboard and the environment that
joins them."""
