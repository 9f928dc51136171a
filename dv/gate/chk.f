// No bound checkers: they bind to RTL modules, which the netlist does not keep.
