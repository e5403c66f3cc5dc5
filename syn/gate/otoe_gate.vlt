`verilator_config
// Units of the netlist from make gate-units, each built on its own
hier_block -module "otoe_regs"
hier_block -module "otoe_sess_table"
hier_block -module "otoe_sess_exec"
hier_block -module "otoe_timer_wheel"
hier_block -module "otoe_rx_parse"
hier_block -module "otoe_rx_deliver"
hier_block -module "otoe_fast_path"
hier_block -module "otoe_tx_sched"
hier_block -module "otoe_rtx_buf"
hier_block -module "otoe_host_dma"
