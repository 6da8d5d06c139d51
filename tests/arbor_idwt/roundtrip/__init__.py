"""Round trip of arbor_dwt into arbor_idwt: the harness module, its cocotb tests and their pytest entry."""
