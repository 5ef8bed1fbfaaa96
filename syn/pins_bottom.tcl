# every port on the bottom edge
set_io_pin_constraint -direction input -region bottom:*
set_io_pin_constraint -direction output -region bottom:*
