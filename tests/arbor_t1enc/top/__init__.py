"""arbor_t1enc top-level tests."""
