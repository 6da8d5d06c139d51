"""arbor_t1enc testbench components: registers, sample source, word sink, monitors, scoreboard."""
