# Innisfail-PTR build targets

TOP ?= ptr_top
RTL_LIST ?= rtl/ptr.f
MACRO_LIST ?= dv/macros.f
MIN_SIZES ?= -GNUM_SESSIONS=64 -GNUM_INSTRUMENTS=1024 -GNUM_ORDERS=4096
ELAB_LOG ?= build/elab/yosys.log

.PHONY: lint elab test

# Lint the default and minimum-size builds
lint:
	scripts/lint.sh $(TOP) "$(RTL_LIST) $(MACRO_LIST)"
	scripts/lint.sh $(TOP) "$(RTL_LIST) $(MACRO_LIST)" $(MIN_SIZES)

# Elaborate the whole design in Yosys
elab:
	scripts/elab.sh $(TOP) "$(RTL_LIST) $(MACRO_LIST)" $(ELAB_LOG)

# Run every unit and top-level test
test:
	python3 -m pytest -v dv
