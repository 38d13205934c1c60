// Lint waivers that apply across files.
`verilator_config
