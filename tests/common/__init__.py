"""Test infrastructure shared by the blocks' testbenches."""
