# MERGE AND ADMISSION BOUNDS
# The merge search and the admission cycle model of the 25G keystream path,
# run at the settings of doc/microarchitecture.rst. They are not part of CI.
# `make bounds` fails when a search or model cannot be built or run, or finds
# a wait, an occupancy or a deadline miss past its bound, or when the model
# finds no miss in a pairing that is known to miss.
BUILD ?= build
BOUNDS_BUILD := $(BUILD)/bounds

# contract, repairs, commands, transmit bound, then the largest transmit and
# receive waits, the op queue depth and the trace of the worst sequence. The
# traces must equal those that the merge unit test replays.
MERGE_BOUNDS := \
	"10 0 1 5 2 1 4" \
	"10 1 1 5 5 2 4 $(BOUNDS_BUILD)/merge_worst_10g.hex" \
	"25 1 1 5 7 3 4 $(BOUNDS_BUILD)/merge_worst_25g.hex"
MERGE_TRACES := merge_worst_10g.hex merge_worst_25g.hex

# backlog, cycles, seeds, receive, transmit ports, longest fragment, receive
# pause (-1 for bursts timed to transmit fragment starts), then for the last
# rows the merge waits, port cap, ports, pipelines, unencrypted and taken as
# received transmit fragments in percent, and whether a decision taken as
# received waits for the next record
ADMISSION_BOUNDS := \
	"48 200000 4 1 4 1024 0" \
	"48 200000 4 1 4 1024 50" \
	"48 200000 4 1 4 1024 -1" \
	"48 200000 4 1 4 32 -1" \
	"48 200000 4 1 4 8 -1" \
	"48 200000 4 0 1 1024 0" \
	"48 200000 4 1 1 1024 0" \
	"48 200000 4 1 2 1024 -1" \
	"48 200000 4 1 4 1024 -1 7 3 0 4 5 20 20 0" \
	"48 200000 4 1 4 4 -1 7 3 0 4 5 0 50 0" \
	"48 200000 4 1 4 2 0 7 3 0 4 5 0 60 0" \
	"48 200000 4 0 1 2 0 7 3 0 4 5 0 80 0"

# The same short fragments with the decision of a fragment taken as received
# waiting for the next record's tick. The model must report misses there.
ADMISSION_MISSES := \
	"48 200000 4 1 4 2 0 7 3 0 4 5 0 60 1" \
	"48 200000 4 0 1 2 0 7 3 0 4 5 0 80 1"

.PHONY: bounds

$(BOUNDS_BUILD)/merge_wait: dv/unit/port_ctrl/merge_wait.c
	@mkdir -p $(@D)
	$(CC) -O2 -Wall -o $@ $<

$(BOUNDS_BUILD)/admission: dv/unit/ks_sched/admission.c
	@mkdir -p $(@D)
	$(CC) -O2 -Wall -o $@ $<

bounds: $(BOUNDS_BUILD)/merge_wait $(BOUNDS_BUILD)/admission
	@passed=0; failed=0; \
	for args in $(MERGE_BOUNDS); do \
	  echo "merge_wait $$args"; \
	  if timeout 600 $(BOUNDS_BUILD)/merge_wait $$args; then passed=$$((passed + 1)); \
	  else echo "failed: merge_wait $$args"; failed=$$((failed + 1)); fi; \
	done; \
	for trace in $(MERGE_TRACES); do \
	  if cmp -s $(BOUNDS_BUILD)/$$trace dv/unit/port_ctrl/$$trace; then passed=$$((passed + 1)); \
	  else echo "failed: dv/unit/port_ctrl/$$trace differs from the search's trace"; failed=$$((failed + 1)); fi; \
	done; \
	for args in $(ADMISSION_BOUNDS); do \
	  echo "admission $$args"; \
	  if timeout 600 $(BOUNDS_BUILD)/admission $$args; then passed=$$((passed + 1)); \
	  else echo "failed: admission $$args"; failed=$$((failed + 1)); fi; \
	done; \
	for args in $(ADMISSION_MISSES); do \
	  echo "admission $$args, misses expected"; \
	  timeout 600 $(BOUNDS_BUILD)/admission $$args; status=$$?; \
	  if [ $$status -eq 1 ]; then passed=$$((passed + 1)); \
	  else echo "failed: admission $$args found no miss (status $$status)"; failed=$$((failed + 1)); fi; \
	done; \
	echo "bounds: $$passed passed, $$failed failed"; [ $$failed -eq 0 ]
