"""Test stimuli: image generators and the case list of the top-level tests."""
