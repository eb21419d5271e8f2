export PLATFORM = asap7
export DESIGN_NAME ?= irz_fma_fp32
export DESIGN_NICKNAME = $(DESIGN_NAME)

export REPO_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/../..)
export VERILOG_FILES = $(REPO_ROOT)/rtl/common/irz_pkg.sv \
                       $(REPO_ROOT)/rtl/common/irz_rst_stage.sv \
                       $(REPO_ROOT)/rtl/common/irz_cmd_reg.sv \
                       $(addprefix $(REPO_ROOT)/,$(shell cat $(REPO_ROOT)/rtl/arith/irz_block_array.f))
export SDC_FILE = $(REPO_ROOT)/syn/arith/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

export CORNER = WC
export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.6
