# ============================================================================
# tools.mk : tool names and options of the build
# ============================================================================

# ----------------------------------------------------------------------------
# Simulator
# ----------------------------------------------------------------------------
SIM             := poppy sim
# A run ends at its 40th error, so that a failing run with a checker firing
# every cycle writes a short log, not one of several gigabytes.
SIM_FLAGS       := --seed 1 --stop-after-errors 40
SIM_TOP         := --top
SIM_INCDIR      := -I
SIM_PARAM       := -G
SIM_FILELIST    := -f
SIM_PASS_TEXT   := TEST PASSED

# Random start state of every register of the design, seed in $(1). The
# -initreg option only seeds UDP tables and leaves the design's registers at X.
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(RTL_TOP)

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
LINT_VERILATOR       := verilator
LINT_VERILATOR_FLAGS := --lint-only -Wall
LINT_VERILATOR_TOP   := --top-module
LINT_VERILATOR_PARAM := -G
LINT_SLANG           := slang
LINT_SLANG_FLAGS     := -Wextra -Werror --quiet
LINT_SLANG_TOP       := --top
LINT_SLANG_PARAM     := -G

# ----------------------------------------------------------------------------
# Formatting
# ----------------------------------------------------------------------------
# The settings file is the house style, and --verify exits non-zero on a file
# that the formatter would change.
FORMAT          := verible-verilog-format
FORMAT_FLAGS    := --flagfile=rtl/verible_format.flags --verify

# ----------------------------------------------------------------------------
# Synthesis lint
# ----------------------------------------------------------------------------
ELAB_LINT       := gatesyn lint
ELAB_LINT_FLAGS := --rules chip --no-latches
ELAB_LINT_TOP   := --top
ELAB_LINT_PARAM := -G
ELAB_LINT_LIST  := -f
# Warning codes that fail the step. SV-276 is a part select or index whose
# range can pass the end of its vector (tools/README.rst gives the message).
ELAB_FAIL_CODES := SV-276
ELAB_FAIL_MATCH  = $(foreach code,$(ELAB_FAIL_CODES),-e '\[$(code)\]')

# ----------------------------------------------------------------------------
# Formal
# ----------------------------------------------------------------------------
FORMAL          := sby
FORMAL_FLAGS    := -f
FORMAL_PREFIX   := --prefix
FORMAL_PASS     := DONE (PASS
FORMAL_DONE     := DONE (

# ----------------------------------------------------------------------------
# Python
# ----------------------------------------------------------------------------
PYTHON          := python3
PYTEST          := $(PYTHON) -m pytest -q -p no:cacheprovider
