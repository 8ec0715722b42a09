# Innisfail-PTR build targets

TOP ?= ptr_top
RTL_LIST ?= rtl/ptr.f
MACRO_LIST ?= dv/macros.f
MIN_SIZES ?= -GNUM_SESSIONS=64 -GNUM_INSTRUMENTS=1024 -GNUM_ORDERS=4096
MID_SIZES ?= -GNUM_SESSIONS=256 -GNUM_INSTRUMENTS=4096 -GNUM_ORDERS=16384
ELAB_LOG ?= build/elab/yosys.log
JOBS ?= $(shell nproc)
MARKER ?= not slow and not gls
GLS_SIZES ?= NUM_SESSIONS 64 NUM_INSTRUMENTS 1024 NUM_ORDERS 4096
GLS_TIMEOUT ?= 4h
PNR_UNITS ?= ptr_chk ptr_ref ptr_exp ptr_ctl ptr_ingress ptr_fb ptr_egress ptr_ord
CELL_UNITS ?= ptr_exp ptr_ord
GRID_UNITS ?= $(PNR_UNITS)

.PHONY: lint elab test coverage scrub model ci synth mutants formal gls pnr grid cells

# Lint the default, minimum and intermediate builds, and refuse unsupported sizes
lint:
	scripts/lint.sh $(TOP) "$(RTL_LIST) $(MACRO_LIST)"
	scripts/lint.sh $(TOP) "$(RTL_LIST) $(MACRO_LIST)" $(MIN_SIZES)
	scripts/lint.sh $(TOP) "$(RTL_LIST) $(MACRO_LIST)" $(MID_SIZES)
	scripts/lint.sh --reject $(TOP) "$(RTL_LIST) $(MACRO_LIST)" -GNUM_SESSIONS=96
	scripts/lint.sh --reject $(TOP) "$(RTL_LIST) $(MACRO_LIST)" -GNUM_INSTRUMENTS=512
	scripts/lint.sh --reject $(TOP) "$(RTL_LIST) $(MACRO_LIST)" -GNUM_ORDERS=65536

# Elaborate the whole design in Yosys
elab:
	scripts/elab.sh $(TOP) "$(RTL_LIST) $(MACRO_LIST)" $(ELAB_LOG)

# Build every model the tests need, then spread the tests over every worker
test:
	python3 -m pytest -q -rs -n $(JOBS) --build-only -m "$(MARKER)" dv
	python3 -m pytest -v -n $(JOBS) --dist worksteal -m "$(MARKER)" dv

# Run the same tests on models built with coverage, then merge and check the floors
coverage:
	rm -rf build/cov/data
	PTR_COVERAGE=1 python3 -m pytest -q -rs -n $(JOBS) --build-only -m "$(MARKER)" dv
	PTR_COVERAGE=1 python3 -m pytest -v -n $(JOBS) --dist worksteal -m "$(MARKER)" dv
	python3 scripts/coverage.py --marker "$(MARKER)" build/cov

# Measure the scrub period at the default sizes (outside CI, several minutes)
scrub:
	python3 -m pytest -v -m slow dv

# Model-check the protocol models (outside CI)
model:
	scripts/model.sh build/model formal/murphi/order_protocol.m formal/murphi/table_pipeline.m

# Run the mutants enabled in dv/mutants.tsv against their tests
mutants:
	python3 scripts/mutants.py run --jobs $(JOBS)

# Prove the formal properties at small sizes and the surviving mutants equivalent
formal:
	python3 dv/common/jobs.py share scripts/formal.sh build/formal
	python3 dv/common/jobs.py share scripts/eqy.sh build/eqy

# Checks run by continuous integration. The three long targets run side by
# side on one jobserver of JOBS slots, and each of their tests, mutants,
# proof tasks and C++ compiles waits for a slot.
ci:
	$(MAKE) lint elab
	$(MAKE) -j$(JOBS) coverage mutants formal

# Synthesize the full-size design and time it at the slow corner (outside CI)
synth:
	scripts/synth.sh build/syn

# Synthesize the minimum sizes and simulate the netlist in Icarus (outside CI)
gls:
	scripts/synth.sh build/gls/syn "$(GLS_SIZES)"
	timeout $(GLS_TIMEOUT) python3 -m pytest -v -n 3 --durations=0 -m gls dv/gls

# Lay out each unit at the minimum sizes and summarize the runs (outside CI, hours)
pnr:
	scripts/pnr.sh build/pnr $(PNR_UNITS)

# Floorplan each unit and check that every macro is joined to the power grid (outside CI)
grid:
	scripts/grid.sh build/grid $(GRID_UNITS)

# Synthesize units alone at the minimum sizes and count cells per submodule (outside CI)
cells:
	scripts/cells.sh build/cells $(CELL_UNITS)
