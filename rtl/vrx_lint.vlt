`verilator_config
// Lint waivers for the shipped RTL

// APB byte address bits [1:0] and PPROT are ignored by the register interface
lint_off -rule UNUSEDSIGNAL -file "*rtl/vrx_regs.v" -match "*'s_apb_paddr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vrx_regs.v" -match "*'s_apb_pprot'*"

// Byte merges build the whole 32-bit word and only the defined fields are stored
lint_off -rule UNUSEDSIGNAL -file "*rtl/vrx_regs.v" -match "*'tick_write'*"
