"""Reference model of the arbor-dwt wavelet front end, written from the specification."""
