# Sorter proof and cover run

FORMAL_TARGETS += formal-sort

SORT_FORMAL := $(abspath $(BUILD))/formal/sort

.PHONY: formal-sort
formal-sort:
	@mkdir -p $(SORT_FORMAL)
	@echo "formal-sort: k-induction proof of the top-N properties"
	cd formal/sort && sby -f -d $(SORT_FORMAL)/prove sort.sby prove
	@echo "formal-sort: cover run"
	cd formal/sort && sby -f -d $(SORT_FORMAL)/cover sort.sby cover
	@echo "formal-sort: PASS"
