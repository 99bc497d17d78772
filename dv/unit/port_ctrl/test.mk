TESTS += port_ctrl
port_ctrl_FILES := dv/unit/port_ctrl/port_ctrl.f
port_ctrl_TOP := tb_lve_port_ctrl
port_ctrl_SEEDS := 1 2 3
