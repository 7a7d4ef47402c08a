# The reset tree was buffered with the other high fan-out nets during placement, so the
# cut of every asynchronous pin is lifted here. Clock tree synthesis and the repairs after
# it then see recovery and removal from the reset synchronizers.
unset_path_exceptions -to [all_registers -async_pins]
