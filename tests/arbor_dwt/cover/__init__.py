"""Coverage measurement of the arbor-dwt RTL: merge of the coverage-mode runs,
the line, branch and cover-point report, and the threshold check."""
