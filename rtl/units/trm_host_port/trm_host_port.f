rtl/units/trm_host_port/trm_host_port_read.sv
rtl/units/trm_host_port/trm_host_port_write.sv
rtl/units/trm_host_port/trm_host_port.sv
