# Reference model library and self-test

BUILD ?= ../../build/model
CFLAGS ?= -std=c99 -O2 -Wall -Wextra -fPIC

SOURCES := vol_fixed.c vol_stages.c vol_trellis.c vol_linear.c vol_memory.c vol_model.c vol_float.c vol_model_dpi.c
HEADERS := vol_model.h vol_model_dpi.h vol_memory.h
OBJECTS := $(SOURCES:%.c=$(BUILD)/%.o)

.PHONY: all test clean lib

all: $(BUILD)/libvol_model.so $(BUILD)/test_model

$(BUILD)/%.o: %.c $(HEADERS)
	@mkdir -p $(BUILD)
	$(CC) $(CFLAGS) -c $< -o $@

lib: $(BUILD)/libvol_model.a

$(BUILD)/libvol_model.a: $(OBJECTS)
	$(AR) rcs $@ $(OBJECTS)

$(BUILD)/libvol_model.so: $(OBJECTS)
	$(CC) -shared -o $@ $(OBJECTS) -lm

$(BUILD)/test_model: test_model.c $(OBJECTS)
	$(CC) $(CFLAGS) -o $@ test_model.c $(OBJECTS) -lm

test: $(BUILD)/test_model
	$(BUILD)/test_model

clean:
	rm -rf $(BUILD)
