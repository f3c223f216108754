FORMAL_JOBS := $(wildcard dv/formal/*/*.sby)
FORMAL_OUT := $(abspath $(BUILD)/formal)
FORMAL_SECONDS ?= 1200

# Every task of every job runs, and the target fails on any result other than
# PASS, so a timeout or an unknown result fails it as well.
formal_run = test -n "$(FORMAL_JOBS)" || { echo "formal: no dv/formal/*/*.sby"; exit 1; }; \
	mkdir -p $(FORMAL_OUT); failed=0; \
	for job in $(FORMAL_JOBS); do \
		folder=$$(dirname $$job); name=$$(basename $$job .sby); \
		tasks=$$(cd $$folder && sby --dumptasks $$name.sby); \
		for task in $${tasks:-default}; do \
			run=$${name}_$$task; test "$$task" = default && task=; \
			start=$$(date +%s); \
			(cd $$folder && timeout $(FORMAL_SECONDS) sby -f -d $(FORMAL_OUT)/$$run $$name.sby $$task) \
				> $(FORMAL_OUT)/$$run.log 2>&1; \
			status=$$?; \
			result=$$(grep -o 'DONE ([A-Z]*' $(FORMAL_OUT)/$$run.log | tail -n 1 | cut -c7-); \
			printf 'formal %-28s %-8s %5d s\n' $$run "$${result:-ERROR}" $$(( $$(date +%s) - start )); \
			if [ $$status -ne 0 ] || [ "$$result" != PASS ]; then \
				failed=1; grep -e 'failed assertion' -e 'ERROR' -e 'Unreached' $(FORMAL_OUT)/$$run.log | head -n 10; \
			fi; \
		done; \
	done; \
	test $$failed -eq 0
