BUILD ?= large
SEED ?= 1
TESTS_DIR ?= tests
TESTS_SRC := dv/tests
TESTS_VLEN_large := 1024
TESTS_VLEN_small := 256
TESTS_VLEN := $(TESTS_VLEN_$(BUILD))

RISCV_CC ?= riscv64-unknown-elf-gcc
RISCV_ARCH := rv64imv_zicsr
SPIKE_DIR := $(shell python3 -c 'import riscv,os;print(os.path.dirname(riscv.__file__))' 2>/dev/null)
SPIKE := $(SPIKE_DIR)/data/bin/spike
SPIKE_ISA = rv64im_zicsr_zve64x_zvl$(TESTS_VLEN)b
SPIKE_LIMIT := 2000000

# Random programs on fixed seeds
TESTS_RANDOM_SEEDS := 1 2 3 4 5 6 7 8
TESTS_RANDOM := $(addprefix rand_,$(TESTS_RANDOM_SEEDS))
# Random arithmetic streams by class, named rgen_<class>_<seed>
TESTS_RANDOM += rgen_alu_1 rgen_alu_2 rgen_alu_3 rgen_fixed_1 rgen_fixed_2 rgen_mul_1 rgen_div_1 \
  rgen_widen_1 rgen_mask_1 rgen_xlu_1 rgen_mul_2 rgen_div_2 rgen_widen_2 rgen_mask_2 rgen_xlu_2 \
  rgen_extend_1 rgen_extend_2 rgen_saturate_1 rgen_saturate_2 rgen_saturate_3 \
  rgen_narrow_1 rgen_narrow_2 rgen_wholemove_1 rgen_wholemove_2 rgen_pressure_10
# Random memory streams of every access form, named rmem_<seed>
TESTS_RANDOM += rmem_1 rmem_2 rmem_3 rmem_4
# The same with one field, named rmemone_<seed>
TESTS_RANDOM += rmemone_1 rmemone_2 rmemone_3 rmemone_4
TESTS_DIRECTED := $(basename $(notdir $(wildcard $(TESTS_SRC)/cases/*.S)))
TESTS_ALL := $(TESTS_DIRECTED) $(TESTS_RANDOM)
TESTS_COMMON := $(wildcard $(TESTS_SRC)/cases/common/*)

TESTS_ELFS := $(addprefix $(TESTS_DIR)/,$(addsuffix .elf,$(TESTS_ALL)))
TESTS_COMMITS := $(addprefix $(TESTS_DIR)/,$(addsuffix .commits,$(TESTS_ALL)))

.PHONY: tests tests-replay tests-clean
.SECONDARY: $(TESTS_ELFS) $(addprefix $(TESTS_DIR)/,$(addsuffix .S,$(TESTS_RANDOM)))
# Programs of seeds outside the lists, such as soak runs, keep their ELF too.
.PRECIOUS: $(TESTS_DIR)/rgen_%.S $(TESTS_DIR)/rgen_%.elf $(TESTS_DIR)/rmem_%.S $(TESTS_DIR)/rmem_%.elf \
  $(TESTS_DIR)/rmemone_%.S $(TESTS_DIR)/rmemone_%.elf $(TESTS_DIR)/rand_%.S $(TESTS_DIR)/rand_%.elf

tests: $(TESTS_COMMITS)

# The stamp changes only when the VLEN does, so logs of the other build are redone.
TESTS_STAMP := $(TESTS_DIR)/.vlen
$(TESTS_STAMP): FORCE_VLEN
	@mkdir -p $(TESTS_DIR)
	@if [ -z "$(TESTS_VLEN)" ]; then echo "tests: unknown BUILD '$(BUILD)'"; exit 1; fi
	@echo $(TESTS_VLEN) | cmp -s - $@ || echo $(TESTS_VLEN) > $@
.PHONY: FORCE_VLEN

$(TESTS_DIR)/rand_%.S: $(TESTS_SRC)/gen/random_program.py
	@mkdir -p $(TESTS_DIR)
	python3 $< --seed $* --out $@

$(TESTS_DIR)/rgen_%.S: $(TESTS_SRC)/gen/random_program.py
	@mkdir -p $(TESTS_DIR)
	python3 $< --classes $(word 1,$(subst _, ,$*)) --seed $(word 2,$(subst _, ,$*)) --length 300 --out $@

$(TESTS_DIR)/rgen_%.elf: $(TESTS_DIR)/rgen_%.S $(TESTS_COMMON)
	$(RISCV_CC) -march=$(RISCV_ARCH) -mabi=lp64 -mcmodel=medany -nostdlib -nostartfiles -static \
	  -Wl,--no-warn-rwx-segments -I$(TESTS_SRC)/cases -T $(TESTS_SRC)/cases/common/link.ld \
	  $(TESTS_SRC)/cases/common/crt.S $< -o $@

$(TESTS_DIR)/rmem_%.S: $(TESTS_SRC)/gen/random_memory.py
	@mkdir -p $(TESTS_DIR)
	python3 $< --seed $* --out $@

$(TESTS_DIR)/rmem_%.elf: $(TESTS_DIR)/rmem_%.S $(TESTS_COMMON)
	$(RISCV_CC) -march=$(RISCV_ARCH) -mabi=lp64 -mcmodel=medany -nostdlib -nostartfiles -static \
	  -Wl,--no-warn-rwx-segments -I$(TESTS_SRC)/cases -T $(TESTS_SRC)/cases/common/link.ld \
	  $(TESTS_SRC)/cases/common/crt.S $< -o $@

$(TESTS_DIR)/rmemone_%.S: $(TESTS_SRC)/gen/random_memory.py
	@mkdir -p $(TESTS_DIR)
	python3 $< --seed $* --one-field --out $@

$(TESTS_DIR)/rmemone_%.elf: $(TESTS_DIR)/rmemone_%.S $(TESTS_COMMON)
	$(RISCV_CC) -march=$(RISCV_ARCH) -mabi=lp64 -mcmodel=medany -nostdlib -nostartfiles -static \
	  -Wl,--no-warn-rwx-segments -I$(TESTS_SRC)/cases -T $(TESTS_SRC)/cases/common/link.ld \
	  $(TESTS_SRC)/cases/common/crt.S $< -o $@

$(TESTS_DIR)/%.elf: $(TESTS_SRC)/cases/%.S $(TESTS_COMMON)
	@mkdir -p $(TESTS_DIR)
	$(RISCV_CC) -march=$(RISCV_ARCH) -mabi=lp64 -mcmodel=medany -nostdlib -nostartfiles -static \
	  -Wl,--no-warn-rwx-segments -I$(TESTS_SRC)/cases -T $(TESTS_SRC)/cases/common/link.ld \
	  $(TESTS_SRC)/cases/common/crt.S $< -o $@

$(TESTS_DIR)/rand_%.elf: $(TESTS_DIR)/rand_%.S $(TESTS_COMMON)
	$(RISCV_CC) -march=$(RISCV_ARCH) -mabi=lp64 -mcmodel=medany -nostdlib -nostartfiles -static \
	  -Wl,--no-warn-rwx-segments -I$(TESTS_SRC)/cases -T $(TESTS_SRC)/cases/common/link.ld \
	  $(TESTS_SRC)/cases/common/crt.S $< -o $@

# Spike must reach tohost with a pass code and log vector instructions.
$(TESTS_DIR)/%.commits: $(TESTS_DIR)/%.elf $(TESTS_STAMP)
	@test -x $(SPIKE) || { echo "tests: Spike not found at $(SPIKE)"; exit 1; }
	timeout 120 $(SPIKE) --isa=$(SPIKE_ISA) --instructions=$(SPIKE_LIMIT) -l --log-commits \
	  --log=$@.tmp $< || { echo "tests: $* failed on Spike"; rm -f $@.tmp; exit 1; }
	@grep -q -E 'e(8|16|32|64) m' $@.tmp || { echo "tests: $* logged no vector instruction"; \
	  rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@

# MODEL AGAINST SPIKE
# Each program's log is replayed through the reference model. Runs listed
# with --ref model accept the differences from Spike that the unit has by
# design, and runs listed with --full-isa use instructions beyond the
# implemented list.
MODEL_BUILD_DIR ?= build/$(BUILD)/unit-model
TESTS_REPLAY := $(MODEL_BUILD_DIR)/kok_replay
TESTS_LISTS := $(TESTS_SRC)/tests.list $(wildcard $(TESTS_SRC)/soak.list)
TESTS_MODEL_ONLY := $(shell awk '!/^\#/ && /--ref model/ {sub(/^@small /, ""); print $$1}' $(TESTS_LISTS))
TESTS_FULL_ISA := $(shell awk '!/^\#/ && /--full-isa/ {sub(/^@small /, ""); print $$1}' $(TESTS_LISTS))

define tests_replay_loop
for t in $(TESTS_ALL); do \
  ref=""; case " $(TESTS_MODEL_ONLY) " in *" $$t "*) ref="--ref model";; esac; \
  case " $(TESTS_FULL_ISA) " in *" $$t "*) ref="$$ref --full-isa";; esac; \
  if $(TESTS_REPLAY) --elf $(TESTS_DIR)/$$t.elf --commits $(TESTS_DIR)/$$t.commits \
      --vlen $(TESTS_VLEN) $$ref > $(TESTS_DIR)/$$t.replay 2>&1; then \
    pass=$$((pass + 1)); \
  else \
    fail=$$((fail + 1)); echo "FAIL replay $$t"; tail -n 4 $(TESTS_DIR)/$$t.replay; \
  fi; \
done
endef

tests-replay: $(TESTS_COMMITS) $(TESTS_REPLAY)
	@pass=0; fail=0; $(tests_replay_loop); \
	echo "tests-replay: $$pass passed, $$fail failed"; test $$fail -eq 0

tests-clean:
	rm -rf $(TESTS_DIR)

include dv/model/model.mk
