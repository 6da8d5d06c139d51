"""arbor_t1enc unit tests."""
