# =============================================================================
# workload.mk : receive programs and the combined workload runs
# =============================================================================

WL_SRC        := dv/tests/cases/workload
WL_BUILD      := build/workload
WL_PROGRAM    := $(WL_BUILD)/fw/wl_rx.elf
WL_ENGINE     := $(WL_BUILD)/wl_model_run
WL_SEEDS      ?= 0:200
WL_JOBS       ?= 2
WL_FW_SOURCES := $(WL_SRC)/wl_start.S $(WL_SRC)/wl_main.c $(WL_SRC)/wl_common.c \
                 $(WL_SRC)/wl_ofdm.c $(WL_SRC)/wl_nb.c
WL_FW_FLAGS   := -march=rv32imc -mabi=ilp32 -Os -ffreestanding -fno-builtin -nostdlib \
                 -nostartfiles -mno-relax -msmall-data-limit=0 -Wall -Wextra -Werror \
                 -Idv/tests/cases/fw -I$(WL_SRC) -T dv/tests/cases/fw/ak_fw.ld

.PHONY: workload workload-fw workload-engine workload-seed workload-design workload-design-seed \
        workload-design-relaxed

# Programs and engine are written under temporary names and renamed, because
# CI runs several workload tests at once.
$(WL_PROGRAM): $(WL_FW_SOURCES) $(WL_SRC)/wl_fw.h dv/tests/cases/fw/ak_isa.h dv/tests/cases/fw/ak_fw.h
	@mkdir -p $(@D)
	riscv64-unknown-elf-gcc $(WL_FW_FLAGS) -o $@.$$$$.tmp $(WL_FW_SOURCES) && mv -f $@.$$$$.tmp $@

# The model's objects are listed when the recipe runs, because build.sh makes
# them in the same recipe.
$(WL_ENGINE): dv/workload/wl_model_run.cpp $(wildcard dv/model/*.cpp dv/model/*.h)
	@mkdir -p $(@D)
	@dv/model/build.sh $(abspath build/model/libak_model.so)
	objects=$$(ls build/model/obj/*.o | grep -v -e ak_model_main.o -e ak_model_test.o -e ak_model_replay.o); \
	g++ -std=c++17 -O2 -Wall -Wextra -Werror -Idv/model -o $@.$$$$.tmp $< $$objects && mv -f $@.$$$$.tmp $@

# Diagnostic image with the OFDM deadlines stretched four times
WL_RELAXED_PROGRAM := $(WL_BUILD)/fw_relaxed/wl_rx.elf

$(WL_RELAXED_PROGRAM): $(WL_FW_SOURCES) $(WL_SRC)/wl_fw.h dv/tests/cases/fw/ak_isa.h dv/tests/cases/fw/ak_fw.h
	@mkdir -p $(@D)
	riscv64-unknown-elf-gcc $(WL_FW_FLAGS) -DWL_LATENCY_SCALE=4u -o $@.$$$$.tmp $(WL_FW_SOURCES) && mv -f $@.$$$$.tmp $@

$(WL_BUILD)/fw_relaxed/wl_rx.%.hex: $(WL_RELAXED_PROGRAM)
	riscv64-unknown-elf-objcopy -O binary -j .$(if $(filter itcm,$*),text,data) $< $@.$$$$.bin && \
	  truncate -s %4 $@.$$$$.bin && od -An -v -tx4 -w4 $@.$$$$.bin > $@.$$$$.tmp && \
	  rm -f $@.$$$$.bin && mv -f $@.$$$$.tmp $@

# Images for the testbench, loaded over APB
$(WL_BUILD)/fw/wl_rx.%.hex: $(WL_PROGRAM)
	riscv64-unknown-elf-objcopy -O binary -j .$(if $(filter itcm,$*),text,data) $< $@.$$$$.bin && \
	  truncate -s %4 $@.$$$$.bin && od -An -v -tx4 -w4 $@.$$$$.bin > $@.$$$$.tmp && \
	  rm -f $@.$$$$.bin && mv -f $@.$$$$.tmp $@

WL_IMAGES     := $(WL_BUILD)/fw/wl_rx.itcm.hex $(WL_BUILD)/fw/wl_rx.dtcm.hex

workload-fw: $(WL_PROGRAM) $(WL_IMAGES)

workload-engine: $(WL_ENGINE)

# Runs on the reference model alone, with job times estimated from the unit
# documents
workload: $(WL_PROGRAM) $(WL_ENGINE)
	@python3 dv/workload/wl_run.py --program $(WL_PROGRAM) --engine $(WL_ENGINE) \
	  --seeds $(WL_SEEDS) --jobs $(WL_JOBS)

# One seed or case file: make workload-seed WL_CASE=3
workload-seed: $(WL_PROGRAM) $(WL_ENGINE)
	@python3 dv/workload/wl_run.py --program $(WL_PROGRAM) --engine $(WL_ENGINE) \
	  --seeds $(WL_CASE) --jobs 1

# The same seeds on the design, through the testbench's workload test. Each
# seed is a full simulation of the design and the model, far outside CI.
WL_DESIGN_SEEDS ?= 0:200
WL_DESIGN_JOBS  ?= 2

workload-design: $(WL_PROGRAM) $(WL_IMAGES)
	@python3 dv/workload/wl_run.py --program $(WL_PROGRAM) --engine dv/workload/wl_tb_run.sh \
	  --out build/workload/design --seeds $(WL_DESIGN_SEEDS) --jobs $(WL_DESIGN_JOBS) --timeout 7200

# One seed or case file on the design: make workload-design-seed WL_CASE=3
workload-design-seed: $(WL_PROGRAM) $(WL_IMAGES)
	@python3 dv/workload/wl_run.py --program $(WL_PROGRAM) --engine dv/workload/wl_tb_run.sh \
	  --out build/workload/design --seeds $(WL_CASE) --jobs 1 --timeout 7200

# The same with OFDM deadlines four times longer, a diagnostic that shows
# how far the chain runs on the design; it does not measure the target
workload-design-relaxed: $(WL_RELAXED_PROGRAM) $(WL_RELAXED_PROGRAM:.elf=.itcm.hex) $(WL_RELAXED_PROGRAM:.elf=.dtcm.hex)
	@WL_DEADLINE_SCALE=4 python3 dv/workload/wl_run.py --program $(WL_RELAXED_PROGRAM) \
	  --engine dv/workload/wl_tb_run.sh --out build/workload/relaxed --seeds $(WL_CASE) --jobs 1 --timeout 7200

# Per-symbol unit time of the OFDM data symbols, from the retire traces of
# design runs: make workload-budget WL_TRACES='build/tb/run/wl_seed_00*/retire.log'
WL_TRACES ?= $(wildcard build/tb/run/wl_seed_*/retire.log)

.PHONY: workload-budget
workload-budget:
	@python3 dv/workload/wl_budget.py $(WL_TRACES)
