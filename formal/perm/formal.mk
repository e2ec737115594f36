# Reorderer proofs

FORMAL_TARGETS += formal-perm

.PHONY: formal-perm

# Three link maps at N_ETA 4 and N_PHI 8, each an unbounded proof by abc pdr,
# and a cover search of depth 16 that reaches a checked tower
formal-perm:
	@mkdir -p $(BUILD)/formal
	cd formal/perm && sby -f -j 2 --prefix $(abspath $(BUILD))/formal/perm perm.sby
