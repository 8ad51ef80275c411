BUILD ?= large
SEED ?= 1
MODEL_BUILD_DIR ?= build/$(BUILD)/unit-model
MODEL_SRC := dv/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Werror
MODEL_HEADERS := $(MODEL_SRC)/kok_model.h $(MODEL_SRC)/kok_model_arith.h

.PHONY: unit-model

MODEL_OBJECTS := $(MODEL_BUILD_DIR)/kok_model.o $(MODEL_BUILD_DIR)/kok_model_arith.o

$(MODEL_BUILD_DIR)/%.o: $(MODEL_SRC)/%.cpp $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD_DIR)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(MODEL_BUILD_DIR)/selftest: $(MODEL_SRC)/selftest.cpp $(MODEL_OBJECTS) $(MODEL_HEADERS)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_SRC) $< $(MODEL_OBJECTS) -o $@

$(MODEL_BUILD_DIR)/kok_replay: $(MODEL_SRC)/replay.cpp $(MODEL_OBJECTS) $(MODEL_HEADERS)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_SRC) $< $(MODEL_OBJECTS) -o $@

# Random programs of the whole Zve64x integer set, replayed with --full-isa
MODEL_FULL_SEEDS := 1 2 3 4
MODEL_FULL := $(addprefix $(MODEL_BUILD_DIR)/full_,$(MODEL_FULL_SEEDS))
.SECONDARY: $(addsuffix .S,$(MODEL_FULL)) $(addsuffix .elf,$(MODEL_FULL))

$(MODEL_BUILD_DIR)/full_%.S: $(TESTS_SRC)/gen/random_program.py
	@mkdir -p $(MODEL_BUILD_DIR)
	python3 $< --seed $* --full --length 1500 --out $@

$(MODEL_BUILD_DIR)/full_%.elf: $(MODEL_BUILD_DIR)/full_%.S $(TESTS_COMMON)
	$(RISCV_CC) -march=$(RISCV_ARCH) -mabi=lp64 -mcmodel=medany -nostdlib -nostartfiles -static \
	  -Wl,--no-warn-rwx-segments -I$(TESTS_SRC)/cases -T $(TESTS_SRC)/cases/common/link.ld \
	  $(TESTS_SRC)/cases/common/crt.S $< -o $@

$(MODEL_BUILD_DIR)/full_%.commits: $(MODEL_BUILD_DIR)/full_%.elf $(TESTS_STAMP)
	@test -x $(SPIKE) || { echo "unit-model: Spike not found at $(SPIKE)"; exit 1; }
	timeout 120 $(SPIKE) --isa=$(SPIKE_ISA) --instructions=$(SPIKE_LIMIT) -l --log-commits \
	  --log=$@.tmp $< && mv $@.tmp $@

# Hand-computed cases, every test program's Spike log, then the whole set
unit-model: $(MODEL_BUILD_DIR)/selftest $(MODEL_BUILD_DIR)/kok_replay $(TESTS_COMMITS) \
    $(addsuffix .elf,$(MODEL_FULL)) $(addsuffix .commits,$(MODEL_FULL))
	@$(MODEL_BUILD_DIR)/selftest --seed $(SEED) > $(MODEL_BUILD_DIR)/selftest.log 2>&1; \
	cat $(MODEL_BUILD_DIR)/selftest.log; \
	pass=$$(sed -n 's/^selftest: \([0-9]*\) passed.*/\1/p' $(MODEL_BUILD_DIR)/selftest.log); \
	fail=$$(sed -n 's/^selftest: .* \([0-9]*\) failed$$/\1/p' $(MODEL_BUILD_DIR)/selftest.log); \
	if [ -z "$$pass" ] || [ -z "$$fail" ]; then pass=0; fail=1; fi; \
	$(tests_replay_loop); \
	for t in $(MODEL_FULL); do \
	  if $(TESTS_REPLAY) --elf $$t.elf --commits $$t.commits --vlen $(TESTS_VLEN) --full-isa \
	      > $$t.replay 2>&1; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); echo "FAIL replay $$t"; tail -n 4 $$t.replay; \
	  fi; \
	done; \
	echo "unit-model: $$pass passed, $$fail failed"; test $$fail -eq 0
