# placement has buffered the reset nets, so recovery and removal checks
# count from here on
unset_path_exceptions -to [all_registers -async_pins]
