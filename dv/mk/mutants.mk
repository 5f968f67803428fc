# equivalence proofs of surviving mutants, outside make test because they take minutes

.PHONY: mutant-proofs

mutant-proofs:
	@BUILD=$(BUILD) bash dv/mutants/prove.sh
