# C reference model, double-precision path

BUILD ?= ../../build/model
CC = gcc
CFLAGS = -O2 -std=c11 -Wall -Wextra -Werror
VENV := $(BUILD)/venv
PYTHON ?= $(VENV)/bin/python
PY_PACKAGES ?= numpy==2.4.6 scipy==1.17.1

# a venv is only built when no other interpreter is given
ifeq ($(PYTHON),$(VENV)/bin/python)
PYTHON_DEP := $(PYTHON)
endif

.PHONY: lib check test precision cascade-precision clean

lib: $(BUILD)/libndb_scene.a $(BUILD)/libndb_scene.so

$(BUILD):
	mkdir -p $@

$(BUILD)/ndb_scene.o: ndb_scene.c ndb_scene.h | $(BUILD)
	$(CC) $(CFLAGS) -fPIC -c $< -o $@

$(BUILD)/libndb_scene.a: $(BUILD)/ndb_scene.o
	ar rcs $@ $^

$(BUILD)/libndb_scene.so: $(BUILD)/ndb_scene.o
	$(CC) -shared $^ -lm -o $@

$(BUILD)/ndb_scene: ndb_scene_main.c ndb_scene.h $(BUILD)/libndb_scene.a
	$(CC) $(CFLAGS) $< $(BUILD)/libndb_scene.a -lm -o $@

$(BUILD)/precision_study: precision_study.c ndb_scene.h $(BUILD)/libndb_scene.a
	$(CC) $(CFLAGS) $< $(BUILD)/libndb_scene.a -lm -o $@

$(BUILD)/cascade_test: cascade_test.c ndb_cascade_model.c ndb_cascade_model.h ndb_model.c ndb_model.h | $(BUILD)
	$(CC) $(CFLAGS) cascade_test.c ndb_cascade_model.c ndb_model.c -o $@

ADAPT_SRC := cascade_adapt_test.c ndb_cascade_adapt.c ndb_cascade_scene.c ndb_cascade_optimum.c \
             ndb_engine_model.c ndb_scene.c
ADAPT_HDR := ndb_cascade_adapt.h ndb_cascade_scene.h ndb_cascade_optimum.h ndb_engine_model.h \
             ndb_scene.h

$(BUILD)/cascade_adapt_test: $(ADAPT_SRC) $(ADAPT_HDR) | $(BUILD)
	$(CC) $(CFLAGS) $(ADAPT_SRC) -lm -o $@

$(BUILD)/cascade_study: cascade_study.c ndb_cascade_optimum.c ndb_cascade_optimum.h | $(BUILD)
	$(CC) $(CFLAGS) cascade_study.c ndb_cascade_optimum.c -lm -o $@

$(VENV)/bin/python: | $(BUILD)
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet $(PY_PACKAGES)

test: check

check: $(BUILD)/ndb_scene $(BUILD)/cascade_test $(BUILD)/cascade_adapt_test $(PYTHON_DEP)
	$(BUILD)/ndb_scene selftest
	$(PYTHON) check_optimum.py $(BUILD)/ndb_scene $(BUILD)/cascade_adapt_test
	$(BUILD)/cascade_test
	$(BUILD)/cascade_adapt_test --known known_fail.txt

# tables for doc/precision.rst, fails when the null requirement is missed
precision: $(BUILD)/precision_study $(BUILD)/cascade_study
	$(BUILD)/precision_study > $(BUILD)/precision.rst; status=$$?; \
	$(BUILD)/cascade_study > $(BUILD)/cascade_precision.rst; cascade=$$?; \
	cat $(BUILD)/precision.rst $(BUILD)/cascade_precision.rst; \
	test $$status -eq 0 && test $$cascade -eq 0

# the cascade tables alone
cascade-precision: $(BUILD)/cascade_study
	$(BUILD)/cascade_study

clean:
	rm -f $(BUILD)/ndb_scene.o $(BUILD)/libndb_scene.a $(BUILD)/libndb_scene.so \
	  $(BUILD)/ndb_scene $(BUILD)/precision_study $(BUILD)/precision.rst \
	  $(BUILD)/cascade_test $(BUILD)/cascade_study $(BUILD)/cascade_precision.rst \
	  $(BUILD)/cascade_adapt_test
