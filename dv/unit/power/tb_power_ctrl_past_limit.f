dv/unit/power/tb_power_ctrl.sv
