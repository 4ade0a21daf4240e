# =============================================================================
# Makefile : reference model library, standalone driver and test programs
# =============================================================================

ROOT      := $(abspath ../..)
BUILD     := $(ROOT)/build/model
CASES     := $(ROOT)/dv/tests/cases/model

CXX       ?= g++
CXXFLAGS  := -std=c++17 -O2 -Wall -Wextra -Werror -fPIC
RV_CC     := riscv64-unknown-elf-gcc
RV_FLAGS  := -march=rv32imc -mabi=ilp32 -nostdlib -nostartfiles -T $(CASES)/link.ld

LIB_SRC   := $(filter-out ak_model_main.cpp ak_model_test.cpp ak_model_replay.cpp ak_vit_ber.cpp,$(wildcard *.cpp))
LIB_OBJ   := $(patsubst %.cpp,$(BUILD)/obj/%.o,$(LIB_SRC))
PROGRAMS  := $(patsubst $(CASES)/%.S,$(BUILD)/%.elf,$(wildcard $(CASES)/*.S)) \
             $(patsubst $(CASES)/%.c,$(BUILD)/%.elf,$(wildcard $(CASES)/*.c))

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------

all: $(BUILD)/ak_model_main $(BUILD)/ak_model_test $(BUILD)/ak_model_replay $(BUILD)/ak_vit_ber \
     $(BUILD)/libak_model.so $(PROGRAMS)

$(BUILD)/obj/%.o: %.cpp ak_model.h | $(BUILD)/obj
	$(CXX) $(CXXFLAGS) -c $< -o $@

$(BUILD)/libak_model.so: $(LIB_OBJ)
	$(CXX) -shared -o $@ $^

$(BUILD)/ak_model_main: ak_model_main.cpp $(LIB_OBJ)
	$(CXX) $(CXXFLAGS) -o $@ $^

$(BUILD)/ak_model_test: ak_model_test.cpp $(LIB_OBJ)
	$(CXX) $(CXXFLAGS) -o $@ $^

$(BUILD)/ak_model_replay: ak_model_replay.cpp $(LIB_OBJ)
	$(CXX) $(CXXFLAGS) -o $@ $^

$(BUILD)/ak_vit_ber: ak_vit_ber.cpp $(LIB_OBJ)
	$(CXX) $(CXXFLAGS) -pthread -o $@ $^

$(BUILD)/%.elf: $(CASES)/%.S $(CASES)/common.inc $(CASES)/link.ld | $(BUILD)
	$(RV_CC) $(RV_FLAGS) -I$(CASES) -o $@ $<

# Random programs are generated into the build folder from a named seed
$(BUILD)/random_%.S: random_program.py | $(BUILD)
	python3 random_program.py $* --out $@

$(BUILD)/random_%.elf: $(BUILD)/random_%.S $(CASES)/common.inc $(CASES)/link.ld
	$(RV_CC) $(RV_FLAGS) -I$(CASES) -o $@ $<

$(BUILD)/%.elf: $(CASES)/%.c $(CASES)/cstart.s $(CASES)/link.ld | $(BUILD)
	$(RV_CC) $(RV_FLAGS) -O2 -ffreestanding -fno-builtin -o $@ $(CASES)/cstart.s $<

$(BUILD) $(BUILD)/obj:
	mkdir -p $@

clean:
	rm -rf $(BUILD)

.PHONY: all clean
