# make gl: the netlist of make synth in Icarus Verilog, from X through reset

GL_NETLIST ?= $(SYN_WORK)/results/asap7/$(SYN_DESIGN)/base/1_2_yosys.v
GL_WORK ?= $(SYN_REPO_DIR)/build/gl
# past the end of the filter's reset flush, which takes 2,048 cycles
GL_CYCLES ?= 3000
GL_TIMEOUT ?= 3600
GL_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_SOURCES = $(SYN_REPO_DIR)/dv/gl/wt_synp_gl_tb.sv $(SYN_REPO_DIR)/dv/gl/fakeram7.v \
  $(SYN_REPO_DIR)/dv/gl/fakeregfile.v

.PHONY: gl

# Icarus says "sorry" about the edge-sensitive specify paths of the flop
# models, which it drops because the check runs without delays. Any warning
# fails the build, because a port width mismatch is only a warning.
gl:
	@test -n "$(FLOW_HOME)" || { echo "FAIL: FLOW_HOME is not set"; exit 1; }
	@test -f $(GL_NETLIST) || { echo "FAIL: no netlist $(GL_NETLIST), run make synth first"; exit 1; }
	@ls $(GL_CELL_DIR)/*RVT*.v $(GL_CELL_DIR)/empty.v > /dev/null || { echo "FAIL: no cell models"; exit 1; }
	mkdir -p $(GL_WORK)
	iverilog -g2012 -s wt_synp_gl_tb -o $(GL_WORK)/sim $(GL_SOURCES) \
	  $(GL_CELL_DIR)/*RVT*.v $(GL_CELL_DIR)/empty.v $(GL_NETLIST) > $(GL_WORK)/build.log 2>&1 \
	  || { cat $(GL_WORK)/build.log; echo "FAIL: gate-level build"; exit 1; }
	@! grep -i warning $(GL_WORK)/build.log || { echo "FAIL: gate-level build warnings"; exit 1; }
	set -o pipefail; timeout $(GL_TIMEOUT) vvp -n $(GL_WORK)/sim +cycles=$(GL_CYCLES) | tee $(GL_WORK)/sim.log
	@grep -q '^PASS' $(GL_WORK)/sim.log || { echo "FAIL: gate-level check"; exit 1; }
