`verilator_config
// Expose only the bench's ports to cocotb, so the netlist compiles as a whole
public_flat_rw -module "tb_top_*" -var "*"
