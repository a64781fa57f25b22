# ============================================================================
# ram_model.py : cycle model of the register file wrapper
# ============================================================================

UNKNOWN = None


class RamModel:
    """Words with a written mask per bit, and the registered read port.

    A bit is known only if it was written since power-up. The read data of a
    cycle is the word read in the previous cycle, and every bit is unknown in
    a cycle after one without a read.
    """

    def __init__(self, width, depth):
        self.width = width
        self.depth = depth
        self.mask = (1 << width) - 1
        self.values = [0] * depth
        self.written = [0] * depth
        self.read_value = 0
        self.read_known = 0

    def read_data(self):
        """(value, known mask) on read_data_o in this cycle."""
        return self.read_value & self.read_known, self.read_known

    def step(self, write_en, write_addr, write_mask, write_data, read_en, read_addr):
        """Clock edge that ends the cycle."""
        if read_en:
            self.read_value = self.values[read_addr]
            self.read_known = self.written[read_addr]
        else:
            self.read_value = 0
            self.read_known = 0
        if write_en:
            write_mask &= self.mask
            self.values[write_addr] = (self.values[write_addr] & ~write_mask) | (write_data & write_mask)
            self.written[write_addr] |= write_mask
