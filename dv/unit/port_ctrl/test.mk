TESTS += port_ctrl
port_ctrl_FILES := dv/unit/port_ctrl/port_ctrl.f
port_ctrl_TOP := tb_lve_port_ctrl
port_ctrl_SEEDS := 1 2 3
TESTS += port_merge
port_merge_FILES := dv/unit/port_ctrl/port_merge.f
port_merge_TOP := tb_lve_port_merge
port_merge_SEEDS := 1 2 3
