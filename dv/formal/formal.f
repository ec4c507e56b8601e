+incdir+${WAC_ROOT}/dv/formal
${WAC_ROOT}/dv/formal/wac_cand_fifo_props.sv
${WAC_ROOT}/dv/formal/wac_out_sched_props.sv
${WAC_ROOT}/dv/formal/wac_event_timer_props.sv
${WAC_ROOT}/dv/formal/wac_minmax_lane_props.sv
${WAC_ROOT}/dv/formal/wac_select_props.sv
${WAC_ROOT}/dv/formal/wac_event_order_props.sv
${WAC_ROOT}/dv/formal/wac_hit_buffers_props.sv
${WAC_ROOT}/dv/formal/wac_bank_switch_props.sv
${WAC_ROOT}/dv/formal/wac_hit_writes_props.sv
