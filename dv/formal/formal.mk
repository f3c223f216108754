FORMAL_JOBS := $(wildcard dv/formal/*/*.sby)
FORMAL_OUT := $(abspath $(BUILD)/formal)
FORMAL_SECONDS ?= 2100

# every task of every job as job/task, read only when the proofs run
FORMAL_TASKS = $(foreach job,$(FORMAL_JOBS),$(addprefix $(basename $(notdir $(job)))/,\
	$(or $(shell cd $(dir $(job)) && sby --dumptasks $(notdir $(job))),default)))

# The tasks run side by side, each on one core. Every task runs, and the target fails on any
# result other than PASS, so a timeout or an unknown result fails it as well.
formal_run = test -n "$(FORMAL_JOBS)" || { echo "formal: no dv/formal/*/*.sby"; exit 1; }; \
	mkdir -p $(FORMAL_OUT); tasks="$(FORMAL_TASKS)"; \
	$(MAKE) --no-print-directory -k -j $(JOBS) --output-sync=target $$(printf 'formal/%s ' $$tasks) \
		|| { echo "formal: a task did not pass"; exit 1; }; \
	echo "formal: $$(echo $$tasks | wc -w) tasks passed"

# one task: formal/txq/prove_guard
formal/%:
	@job=$(filter %/$(firstword $(subst /, ,$*)).sby,$(FORMAL_JOBS)); task=$(lastword $(subst /, ,$*)); \
	run=$(subst /,_,$*); test "$$task" = default && task=; \
	start=$$(date +%s); \
	(cd $$(dirname $$job) && timeout $(FORMAL_SECONDS) sby -f -d $(FORMAL_OUT)/$$run $$(basename $$job) $$task) \
		> $(FORMAL_OUT)/$$run.log 2>&1; \
	status=$$?; \
	result=$$(grep -o 'DONE ([A-Z]*' $(FORMAL_OUT)/$$run.log | tail -n 1 | cut -c7-); \
	printf 'formal %-28s %-8s %5d s\n' $$run "$${result:-ERROR}" $$(( $$(date +%s) - start )); \
	if [ $$status -ne 0 ] || [ "$$result" != PASS ]; then \
		grep -e 'failed assertion' -e 'ERROR' -e 'Unreached' $(FORMAL_OUT)/$$run.log | head -n 10; exit 1; \
	fi
