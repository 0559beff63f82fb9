ACCURACY_BUILD ?= build/accuracy
ACCURACY_CC := gcc -std=c11 -O2 -Wall -Wextra -Werror
ACCURACY_SRCS := dv/accuracy/sfh_accuracy.c dv/c/sfh_model.c dv/c/sfh_venue.c

# per-symbol lines stay in the log, the summary and the result line are printed
.PHONY: accuracy
accuracy:
	@mkdir -p $(ACCURACY_BUILD)
	@$(ACCURACY_CC) -Idv/c -o $(ACCURACY_BUILD)/sfh_accuracy $(ACCURACY_SRCS) -lm \
		|| { echo "FAIL accuracy: build"; exit 1; }
	@timeout 600 $(ACCURACY_BUILD)/sfh_accuracy > $(ACCURACY_BUILD)/accuracy.log 2>&1; \
	status=$$?; \
	grep -v -E '^(venue_|PASS accuracy|FAIL accuracy)' $(ACCURACY_BUILD)/accuracy.log; \
	line=$$(tail -1 $(ACCURACY_BUILD)/accuracy.log | grep -E '^(PASS|FAIL) accuracy'); \
	if [ -z "$$line" ]; then echo "FAIL accuracy: no result line (exit status $$status)"; exit 1; fi; \
	if [ $$status -ne 0 ]; then case "$$line" in PASS*) line="FAIL accuracy: exit status $$status" ;; esac; fi; \
	echo "$$line"; \
	case "$$line" in PASS*) ;; *) exit 1 ;; esac
