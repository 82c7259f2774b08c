# CI stages that share one job server

.PHONY: all test formal mutants coverage-report

all: test formal mutants coverage-report

# Start the test stage first, because its coverage build and top-level cases are the longest chain
test:
	+@.ci/stage test COVERAGE=1

formal mutants:
	+@.ci/stage $@

# Report coverage once the test stage has ended, whatever its outcome
coverage-report: test
	+@.ci/stage coverage-report
