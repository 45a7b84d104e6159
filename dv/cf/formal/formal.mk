# Color-flow proofs and their simulator runs, added to the slice's lists

CF_FORMAL_DIR := dv/cf/formal
CF_FORMAL_PKG := $(RTL_DIR)/cf/kdb_cf_pkg.sv

FORMAL_JOBS += $(addprefix $(CF_FORMAL_DIR)/, \
	buffers:prove buffers:cover \
	reader:prove reader:cover \
	pages:prove pages:cover)

FORMAL_SVA += \
	$(CF_FORMAL_DIR)/buffers:tb_kdb_cf_buffers_sva:$(CF_FORMAL_PKG),$(RTL_DIR)/kdb_ram_sp.sv,$(RTL_DIR)/cf/kdb_cf_ingest_buffers.sv,$(RTL_DIR)/cf/kdb_cf_ingest.sv,$(RTL_DIR)/cf/kdb_cf_ens_mem.sv,$(RTL_DIR)/cf/kdb_cf_clutter_reader.sv \
	$(CF_FORMAL_DIR)/pages:tb_kdb_cf_pages_sva:$(CF_FORMAL_PKG),$(RTL_DIR)/cf/kdb_cf_regs.sv
