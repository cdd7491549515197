"""Python helpers shared by the benches of tests/top and tests/spi."""
