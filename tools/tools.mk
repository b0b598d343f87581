# tool commands; the rest of the build names only these variables

# simulator: four-state, assertions on, exits non-zero on $error or a failed assertion
SIM_RUN ?= poppy sim
SIM_TOP_PARAM = -G$(1)
# random start state of every register of the named module, drawn from the seed
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module $(2)

# synthesis front end: latches, combinational loops, undriven and multiply driven nets are errors
ELAB_LINT ?= gatesyn lint --rules chip --no-latches

# synthesis, the router (run by the OpenROAD flow scripts) and equivalence
SYNTH ?= gatesyn
LAYOUT_EXE ?= $(shell command -v laypnr)
EQUIV ?= eqcheck
