# symbiyosys proofs of the small-size wrappers in dv/formal, outside make test

.PHONY: formal

formal:
	@BUILD=$(BUILD) bash dv/formal/run.sh
