`verilator_config
// Ports of the harness that cocotb drives and reads
public_flat_rw -module "dld_tb" -var "clk"
public_flat_rw -module "dld_tb" -var "adc_*"
public_flat_rw -module "dld_tb" -var "rst_n"
public_flat_rw -module "dld_tb" -var "player_*"
public_flat_rw -module "dld_tb" -var "ts_*"
public_flat_rw -module "dld_tb" -var "watchdog_*"
public_flat_rw -module "dld_tb" -var "alarm_*"
public_flat_rw -module "dld_tb" -var "drain_*"
public_flat_rw -module "dld_tb" -var "apb_*"
public_flat_rw -module "dld_tb" -var "m_axi_*"
public_flat_rw -module "dld_tb" -var "dram_*"
public_flat_rw -module "dld_tb" -var "ram_axi_*"
public_flat_rw -module "dld_tb" -var "irq"
public_flat_rw -module "dld_tb" -var "lock"
public_flat_rw -module "dld_tb" -var "core_cycles"
public_flat_rw -module "dld_tb" -var "loader_*"
