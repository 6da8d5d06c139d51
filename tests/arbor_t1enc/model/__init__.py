"""Reference model of arbor_t1enc (tier-1 encoder, its own decoder, a test-side tier-2 writer), written from the specification."""
