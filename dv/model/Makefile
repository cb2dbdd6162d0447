CC      ?= gcc
CFLAGS  ?= -std=c11 -O2 -Wall -Wextra -Werror -fPIC
BUILD   ?= ../../build/model
SOURCES := tpc.c notch.c
OBJECTS := $(SOURCES:%.c=$(BUILD)/%.o)

.PHONY: all clean

all: $(BUILD)/libtndmodel.a $(BUILD)/libtndmodel.so

$(BUILD)/%.o: %.c %.h
	@mkdir -p $(BUILD)
	$(CC) $(CFLAGS) -c $< -o $@

$(BUILD)/libtndmodel.a: $(OBJECTS)
	ar rcs $@ $^

$(BUILD)/libtndmodel.so: $(OBJECTS)
	$(CC) -shared -o $@ $^ -lm

clean:
	rm -f $(OBJECTS) $(BUILD)/libtndmodel.a $(BUILD)/libtndmodel.so
