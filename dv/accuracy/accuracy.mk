ACCURACY_BUILD ?= build/accuracy
ACCURACY_CC := gcc -std=c11 -O2 -Wall -Wextra -Werror
ACCURACY_SRCS := dv/accuracy/sfh_accuracy.c dv/c/sfh_model.c dv/c/sfh_venue.c

# the venue's default time steps, then idle steps of up to 2^33 ns
ACCURACY_RUNS := accuracy accuracy_long_idle:--long-idle

# per-symbol lines stay in the logs, the summaries and the result lines are printed
.PHONY: accuracy
accuracy:
	@mkdir -p $(ACCURACY_BUILD)
	@$(ACCURACY_CC) -Idv/c -o $(ACCURACY_BUILD)/sfh_accuracy $(ACCURACY_SRCS) -lm \
		|| { echo "FAIL accuracy: build"; exit 1; }
	@dv/accuracy/run_accuracy.sh $(ACCURACY_BUILD)/sfh_accuracy $(ACCURACY_BUILD) dv/tests/known_failures.txt \
		$(ACCURACY_RUNS)
