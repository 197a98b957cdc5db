# Line, branch and cover-point coverage

.PHONY: coverage

coverage:
	@$(CHECK) coverage sh -c 'echo "coverage flow not built"; exit 1'
