"""Reference model of the arbor_idwt inverse 5/3 block, written from the specification."""
