# Cloud netlist and its derived forms, built into build/cloud
ROOT := $(abspath ../..)
OUT ?= $(ROOT)/build/cloud
PY ?= python3

all: $(OUT)/control_points.txt

$(OUT)/cloud_netlist.json: lnl_tb_cloud.sv lnl_tb_cloud.ys
	mkdir -p $(OUT)
	cp lnl_tb_cloud.sv $(OUT)/
	cd $(OUT) && TMPDIR=/tmp yosys -q -s $(CURDIR)/lnl_tb_cloud.ys

$(OUT)/control_points.txt: $(OUT)/cloud_netlist.json lnl_cloud.py
	$(PY) lnl_cloud.py $(OUT)

clean:
	rm -rf $(OUT)

.PHONY: all clean
