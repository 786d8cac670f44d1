# Team tool commands. Nothing outside tools/ names these tools; the Makefile calls the macros below.

# SIMULATION
# Simulation threads of one run. With the default the simulator takes several cores a run, which in a parallel
# regression spends about twice the CPU time for the same result, so every run keeps to one.
SIM_THREADS ?= 1
# Even with one thread the simulator works on further cores beside the run, and the CPU time of a long test
# swings by a factor of four with the load. --repeat keeps a one-thread run on one path on one CPU, which
# gives the same log for a half to two thirds of the CPU time of a top-level test. A unit test of a few
# seconds takes up to a second more.
SIM_OPTIONS = --threads $(SIM_THREADS) --repeat
# $(1) file list, $(2) top, $(3) seed, $(4) extra arguments (plusargs, -G parameters)
SIM_RUN = poppy sim $(SIM_OPTIONS) -f $(1) --top $(2) --seed $(3) $(4)
SIM_PARAM = -G $(1)
# Random start state of every register below module $(1), drawn from seed $(2)
SIM_RANDOM_INIT = --two-state=random:$(2) --two-state-module $(1)
SIM_VERSION = poppy --version
# One build for many runs: $(1) time-out of a run in seconds, $(2) lanes file with the seed and arguments of
# one run a line, $(3) batch folder, $(4) test folder, $(5) file list, $(6) top, $(7) test names in lane order.
# Each test gets its .log, .rc and .time in the test folder.
SIM_BATCH = SIM_OPTIONS="$(SIM_OPTIONS)" tools/sim_batch.sh $(1) $(2) $(3) $(4) $(5) $(6) $(7)
SIM_LANE = --seed $(1) $(2)

# ELABORATION CHECK
# $(1) top, $(2) file list, $(3) parameter assignments NAME=VALUE, $(4) macro models, read as trusted black boxes
ELAB_CHECK = gatesyn lint --top $(1) --rules chip --no-latches $(addprefix --ours ,$(4)) $(addprefix -G ,$(3)) -f $(2)
ELAB_VERSION = gatesyn --version

# SYNTHESIS
SYN_VERSION = gatesyn --version
EQ_VERSION = eqcheck --version
PNR_EXE = $(shell command -v laypnr)
