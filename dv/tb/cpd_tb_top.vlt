`verilator_config

// only the harness is reached from Python; making every design signal public stalls the build
public_flat_rw -module "cpd_tb_top" -var "*"
