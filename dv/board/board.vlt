`verilator_config
// Each chip stays one class that its six instances share, rather than six
// inlined copies of the whole design, which took six times the C++ to compile
no_inline -module "dct_top"
