# read after constraints.sdc by synthesis only

# Asynchronous set and clear pins are left untimed in synthesis, because the
# reset nets stay unbuffered until placement. The layout times their recovery
# and removal with the buffered trees.
set_false_path -to [all_registers -async_pins]
