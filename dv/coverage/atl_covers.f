dv/coverage/atl_core_cover.sv
dv/coverage/atl_ingress_tx_cover.sv
dv/coverage/atl_pipeline_cover.sv
