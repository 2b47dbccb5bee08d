# A bench's models are verilated from the folder above RTL, with its files named from there. The
# generated C++ then does not depend on where the tree lies, and a mutant's copy of rtl/ finds
# every file its line does not reach in the compiler cache. RTL must be set before the include.
RTL_HOME = $(abspath $(RTL)/..)
from_home = $(foreach file,$(1),$(if $(filter $(RTL)/%,$(file)),$(patsubst \
  $(RTL)/%,$(notdir $(abspath $(RTL)))/%,$(file)),$(abspath $(file))))
VERILATE = cd $(RTL_HOME) && $(VERILATOR)
