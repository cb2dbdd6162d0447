CC      ?= gcc
CFLAGS  ?= -std=c11 -O2 -Wall -Wextra -Werror -fPIC
BUILD   ?= ../../build/model
PYTHON  ?= python3

# model sources, one line each
SOURCES := tpc.c
SOURCES += notch.c
SOURCES += model_back.c
SOURCES += model_timing.c
SOURCES += model_carrier.c
SOURCES += model_demapper.c
SOURCES += model_demod.c
SOURCES += model_front.c
SOURCES += model_jobs.c
SOURCES += model_probe.c
SOURCES += model_top.c

# self-check programs, each test_NAME.c with a run-test_NAME rule below
TESTS := test_back
TESTS += test_demod
TESTS += test_front

OBJECTS := $(SOURCES:%.c=$(BUILD)/%.o)
HEADERS := $(wildcard *.h)

.PHONY: all check clean $(TESTS:%=run-%)

all: $(BUILD)/libtndmodel.a $(BUILD)/libtndmodel.so

$(BUILD)/%.o: %.c $(HEADERS)
	@mkdir -p $(BUILD)
	$(CC) $(CFLAGS) -c $< -o $@

$(BUILD)/libtndmodel.a: $(OBJECTS)
	rm -f $@
	ar rcs $@ $^

$(BUILD)/libtndmodel.so: $(OBJECTS)
	$(CC) -shared -o $@ $^ -lm

$(BUILD)/test_%: test_%.c $(HEADERS) $(BUILD)/libtndmodel.a
	$(CC) $(CFLAGS) $< $(BUILD)/libtndmodel.a -lm -o $@

check: $(TESTS:%=run-%)

# replay of an input trace or a terminal-model case
all: $(BUILD)/model_run
$(BUILD)/model_run: model_run.c $(HEADERS) $(BUILD)/libtndmodel.a
	$(CC) $(CFLAGS) $< $(BUILD)/libtndmodel.a -lm -o $@

# back end against codewords from the terminal model's encoder
run-test_back: $(BUILD)/test_back
	$(PYTHON) ../py/back_vectors.py $(BUILD)/back_vectors.txt
	$(BUILD)/test_back $(BUILD)/back_vectors.txt

# timing, carrier and demapper against terminal-model bursts and the Gardner S-curve
run-test_demod: $(BUILD)/test_demod
	$(PYTHON) ../py/demod_vectors.py $(BUILD)/demod_vectors.txt
	$(BUILD)/test_demod $(BUILD)/demod_vectors.txt

# front end and sequencer against hand-derived cases of the front-end and detector pages
run-test_front: $(BUILD)/test_front
	$(BUILD)/test_front

clean:
	rm -f $(OBJECTS) $(BUILD)/libtndmodel.a $(BUILD)/libtndmodel.so $(TESTS:%=$(BUILD)/%)
