# Innisfail-PTR build targets

TOP ?= ptr_top
RTL_LIST ?= rtl/ptr.f
MACRO_LIST ?= dv/macros.f
MIN_SIZES ?= -GNUM_SESSIONS=64 -GNUM_INSTRUMENTS=1024 -GNUM_ORDERS=4096
ELAB_LOG ?= build/elab/yosys.log
PNR_UNITS ?= ptr_chk ptr_ref ptr_exp ptr_ctl ptr_ingress ptr_fb ptr_egress ptr_ord

.PHONY: lint elab test scrub model ci synth mutants formal pnr

# Lint the default and minimum-size builds
lint:
	scripts/lint.sh $(TOP) "$(RTL_LIST) $(MACRO_LIST)"
	scripts/lint.sh $(TOP) "$(RTL_LIST) $(MACRO_LIST)" $(MIN_SIZES)

# Elaborate the whole design in Yosys
elab:
	scripts/elab.sh $(TOP) "$(RTL_LIST) $(MACRO_LIST)" $(ELAB_LOG)

# Run every unit and top-level test; tests sharing a build stay on one worker
test:
	python3 -m pytest -v -n auto --dist loadgroup -m "not slow" dv

# Measure the scrub period at the default sizes (outside CI, several minutes)
scrub:
	python3 -m pytest -v -m slow dv

# Model-check the protocol models (outside CI)
model:
	scripts/model.sh build/model formal/murphi/order_protocol.m formal/murphi/table_pipeline.m

# Run the mutants enabled in dv/mutants.tsv against their tests
mutants:
	python3 scripts/mutants.py run

# Prove the formal properties at small sizes (outside CI)
formal:
	scripts/formal.sh build/formal

# Checks run by continuous integration
ci: lint test elab mutants

# Synthesize the full-size design and time it at the slow corner (outside CI)
synth:
	scripts/synth.sh build/syn

# Lay out each unit at the minimum sizes and summarize the runs (outside CI, hours)
pnr:
	scripts/pnr.sh build/pnr $(PNR_UNITS)
