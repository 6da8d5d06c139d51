"""arbor_t1enc tests: the model, and (later) unit and top-level benches."""
