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

.PHONY: lib check test precision clean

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

$(VENV)/bin/python: | $(BUILD)
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet $(PY_PACKAGES)

test: check

check: $(BUILD)/ndb_scene $(PYTHON_DEP)
	$(BUILD)/ndb_scene selftest
	$(PYTHON) check_optimum.py $(BUILD)/ndb_scene

# tables for doc/precision.rst, fails when the null requirement is missed
precision: $(BUILD)/precision_study
	$(BUILD)/precision_study > $(BUILD)/precision.rst; status=$$?; \
	cat $(BUILD)/precision.rst; exit $$status

clean:
	rm -f $(BUILD)/ndb_scene.o $(BUILD)/libndb_scene.a $(BUILD)/libndb_scene.so \
	  $(BUILD)/ndb_scene $(BUILD)/precision_study $(BUILD)/precision.rst
