# Exclude the asynchronous reset pins of the registers from timing
set_false_path -to [all_registers -async_pins]
