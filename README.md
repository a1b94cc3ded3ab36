# Piacenza-PCIeSW

## Testing

Run `make ci` from the top of the repository to test the design. It compares a fresh run of the vector generator with the committed vectors, lints every shipped build, runs every registered test and elaborates the design in Yosys. `bash .ci/run` installs whatever is missing and then runs the same command.
