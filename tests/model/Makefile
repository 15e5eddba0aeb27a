# Reference model: self-test and measurements (standalone gcc build; the DPI
# file puf_dpi.c is compiled by Verilator with the benches).
BUILD := ../../build/model
CC := gcc
CFLAGS := -O2 -std=c11 -Wall -Wextra -Werror -pthread
LDLIBS := -lm -pthread

.PHONY: all test selftest measure clean

all: $(BUILD)/test_model $(BUILD)/puf_cli

$(BUILD):
	mkdir -p $(BUILD)

$(BUILD)/puf_model.o: puf_model.c puf_model.h | $(BUILD)
	$(CC) $(CFLAGS) -c puf_model.c -o $@

$(BUILD)/test_model: test_model.c $(BUILD)/puf_model.o puf_model.h
	$(CC) $(CFLAGS) test_model.c $(BUILD)/puf_model.o -o $@ $(LDLIBS)

$(BUILD)/puf_cli: puf_cli.c $(BUILD)/puf_model.o puf_model.h
	$(CC) $(CFLAGS) puf_cli.c $(BUILD)/puf_model.o -o $@ $(LDLIBS)

selftest: $(BUILD)/test_model
	$(BUILD)/test_model

# Every MEASURE line that puf_cli measure prints; each must be there.
MEASURES := bare_arbiter_reliability_pct tuned_sigma_noise \
  $(foreach e,e1 e0,$(foreach m,pure all screened unreliable, \
    rel95_votes_$(m)_$(e) rel95_reliability_$(m)_$(e) \
    rel95_evals_per_response_$(m)_$(e) v7_reliability_$(m)_$(e)) \
    $(foreach m,pure all screened,rel95_std_err_$(m)_$(e)) \
    $(foreach m,all screened unreliable,rel95_eval_ratio_$(m)_vs_pure_$(e))) \
  v7_reliability_off reliability_pairs reliability_time_s \
  gsac_mean_flip_probability gsac_worst_deviation model_run_errors

# Noise tuning, the reliability target on 3,072 response pairs with one
# thread per core (specification section 17.4), the figures at V 7 (default
# MAX_VOTES), and GSAC. Fails on a non-zero exit, a missing expected line, a
# MEASURE line without a number or with a target but no MET/MISSED, and a
# MISSED target not listed as 'model/<name>' in tests/known_issues.txt.
measure: $(BUILD)/puf_cli
	@echo "$(BUILD)/puf_cli measure"; \
	$(BUILD)/puf_cli measure >$(BUILD)/measure.log; rc=$$?; \
	cat $(BUILD)/measure.log; \
	if [ $$rc -ne 0 ]; then echo "FAIL puf_cli measure exit $$rc"; exit 1; fi; \
	awk -v want="$(MEASURES)" ' \
	  FILENAME == ARGV[1] { \
	    if ($$1 ~ /^model\//) known[substr($$1, 7)] = 1; next } \
	  $$1 != "MEASURE" { next } \
	  { seen[$$2] = 1 } \
	  $$3 !~ /^-?[0-9]+(\.[0-9]+)?$$/ || \
	  (/ target / && $$NF != "MET" && $$NF != "MISSED") { \
	    print "FAIL unparsed: " $$0; bad++; next } \
	  $$NF == "MISSED" && ($$2 in known) { print "KNOWN missed: " $$2 } \
	  $$NF == "MISSED" && !($$2 in known) { print "FAIL missed: " $$2; bad++ } \
	  END { n = split(want, w, " "); \
	    for (i = 1; i <= n; i++) if (!(w[i] in seen)) { \
	      print "FAIL MEASURE line missing: " w[i]; bad++ } \
	    print "measure check: " n " lines expected, " bad + 0 " failures"; \
	    exit (bad > 0) }' ../known_issues.txt $(BUILD)/measure.log

# The self-test must pass; a target missed and not listed as known fails.
test: selftest measure
