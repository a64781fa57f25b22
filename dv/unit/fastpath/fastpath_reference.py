# ============================================================================
# fastpath_reference.py : unit models of the fast-path datasheet section
# ============================================================================

NUM_CORES = 32
NUM_CLUSTERS = 8
CORES_PER_CLUSTER = 4
NUM_SENSORS = 8
MARGIN_MAX = 63
LEVEL_MAX = 7
FRACTION_BITS = 7
THERMAL_MAX = 1023


# ============================================================================
# Packed structs
# ============================================================================
class Struct:
    """A packed struct given as (name, width, count) fields, first field at the MSB."""

    def __init__(self, *fields):
        self.fields = []
        offset = sum(width * count for _, width, count in fields)
        for name, width, count in fields:
            offset -= width * count
            self.fields.append((name, width, count, offset))
        self.width = sum(width * count for _, width, count in fields)

    def pack(self, values):
        word = 0
        for name, width, count, offset in self.fields:
            value = values.get(name, [0] * count if count > 1 else 0)
            items = value if count > 1 else [value]
            for index, item in enumerate(items):
                word |= (item & ((1 << width) - 1)) << (offset + index * width)
        return word

    def unpack(self, word):
        values = {}
        for name, width, count, offset in self.fields:
            mask = (1 << width) - 1
            items = [(word >> (offset + index * width)) & mask for index in range(count)]
            values[name] = items if count > 1 else items[0]
        return values


MARGIN_CFG = Struct(("warn_threshold", 6, 8), ("emerg_threshold", 6, 8), ("debounce", 8, 1))
DROOP_REC = Struct(("cluster", 3, 1), ("timestamp", 23, 1), ("min_code", 6, 1))
MARGIN_STATUS = Struct(("warning", 1, 8), ("emergency", 1, 8), ("event_end", 1, 8),
                       ("last_event", 29, 8))
DROOP_CFG = Struct(("warn_level", 3, 1), ("crit_level", 3, 1), ("ext_level", 3, 1),
                   ("hold", 16, 1), ("dwell", 16, 1), ("slot_len", 8, 1))
DROOP_STATUS = Struct(("level", 3, 8), ("stretch", 1, 8))
THERMAL_CFG = Struct(("filter_shift", 3, 1), ("hot_set", 10, 1), ("hot_clear", 10, 1),
                     ("crit_set", 10, 1), ("crit_clear", 10, 1), ("invalid_limit", 8, 1),
                     ("ext_in_enable", 1, 1), ("ext_out_select", 4, 1))
THERMAL_STATUS = Struct(("temperature", 10, 8), ("hot", 1, 8), ("critical", 1, 8),
                        ("invalid", 1, 8), ("ext_active", 1, 1), ("hot_rise", 1, 1),
                        ("crit_rise", 1, 1), ("invalid_rise", 1, 1))


def pack_list(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def unpack_list(word, width, count):
    return [(word >> (index * width)) & ((1 << width) - 1) for index in range(count)]


def bits(values):
    return pack_list(values, 1)


# ============================================================================
# Margin aggregator
# ============================================================================
class MarginModel:
    """Cycle model of the margin aggregator at its own ports."""

    def __init__(self):
        self.lowest = [MARGIN_MAX] * NUM_CLUSTERS
        self.raw = [0] * NUM_CLUSTERS
        self.emergency = [0] * NUM_CLUSTERS
        self.warning = [0] * NUM_CLUSTERS
        self.count = [0] * NUM_CLUSTERS
        self.active = [0] * NUM_CLUSTERS
        self.start_time = [0] * NUM_CLUSTERS
        self.minimum = [0] * NUM_CLUSTERS
        self.pending = [0] * NUM_CLUSTERS
        self.rec_valid = 0
        self.rec = (0, 0, 0)
        self.records = []
        self.lost = 0
        self.ended = 0

    @staticmethod
    def register(code, cfg):
        """Cluster minimum and flags loaded into the input register from the port codes."""
        channels = [code[c * CORES_PER_CLUSTER:(c + 1) * CORES_PER_CLUSTER]
                    for c in range(NUM_CLUSTERS)]
        lowest = [min(codes) for codes in channels]
        raw = [int(any(value <= cfg["warn_threshold"][c] for value in channels[c]))
               for c in range(NUM_CLUSTERS)]
        emergency = [int(any(value <= cfg["emerg_threshold"][c] for value in channels[c]))
                     for c in range(NUM_CLUSTERS)]
        return lowest, raw, emergency

    def comparisons(self, cfg):
        return list(self.raw), list(self.emergency)

    def taken(self, rec_ready):
        """Cluster whose pending record loads into the output register in this cycle."""
        if any(self.pending) and (not self.rec_valid or rec_ready):
            return self.pending.index(1)
        return None

    def discarded(self, cfg, rec_ready):
        """Clusters whose pending record is lost to a new event starting in this cycle."""
        raw, emergency = self.comparisons(cfg)
        take = self.taken(rec_ready)
        return [c for c in range(NUM_CLUSTERS) if self.pending[c] and c != take
                and not self.active[c] and (raw[c] or emergency[c])]

    def outputs(self, cfg, rec_ready=1):
        raw, emergency = self.comparisons(cfg)
        finish = [int(self.active[c] and not raw[c] and not emergency[c] and not self.warning[c])
                  for c in range(NUM_CLUSTERS)]
        return {
            "emergency": emergency,
            "warning": list(self.warning),
            "rec_valid": self.rec_valid,
            "rec": self.rec,
            "rec_lost": len(self.discarded(cfg, rec_ready)),
            "event_end": finish,
            "last_event": [(self.start_time[c] << 6) | self.minimum[c]
                           for c in range(NUM_CLUSTERS)],
        }

    def step(self, code, cfg, timestamp, rec_ready):
        raw, emergency = self.comparisons(cfg)
        last = max(cfg["debounce"], 1) - 1

        warning = list(self.warning)
        for c in range(NUM_CLUSTERS):
            if raw[c] == self.warning[c]:
                self.count[c] = last
            elif self.count[c] == 0:
                warning[c] = raw[c]
                self.count[c] = last
            else:
                self.count[c] -= 1

        start = [int(not self.active[c] and (raw[c] or emergency[c])) for c in range(NUM_CLUSTERS)]
        finish = [int(self.active[c] and not raw[c] and not emergency[c] and not self.warning[c])
                  for c in range(NUM_CLUSTERS)]

        take = self.taken(rec_ready)
        lost = self.discarded(cfg, rec_ready)
        self.lost += len(lost)
        self.ended += sum(finish)
        if self.rec_valid and rec_ready:
            self.records.append(self.rec)
        if take is not None:
            self.rec = (take, self.start_time[take], self.minimum[take])
            self.rec_valid = 1
        elif self.rec_valid and rec_ready:
            self.rec_valid = 0

        for c in range(NUM_CLUSTERS):
            self.pending[c] = int((self.pending[c] and c != take and not start[c]) or finish[c])
            lowest = self.lowest[c]
            if start[c]:
                self.start_time[c] = (timestamp >> 3) & ((1 << 23) - 1)
                self.minimum[c] = lowest
            elif self.active[c] and not finish[c]:
                self.minimum[c] = min(self.minimum[c], lowest)
            self.active[c] = int(start[c] or (self.active[c] and not finish[c]))

        self.warning = warning
        self.lowest, self.raw, self.emergency = self.register(code, cfg)


# ============================================================================
# Droop sequencer
# ============================================================================
class DroopModel:
    """Release counted in visits after the last restart, as the datasheet states it."""

    def __init__(self):
        self.level = [0] * NUM_CLUSTERS
        self.stretch = [0] * NUM_CLUSTERS
        self.visits = [0] * NUM_CLUSTERS
        self.next_step = [None] * NUM_CLUSTERS
        self.steps = []

    def request(self, cfg, c, emergency, warning, critical, ext_active, fault):
        level = 0
        if warning[c]:
            level = max(level, cfg["warn_level"])
        if critical[c]:
            level = max(level, cfg["crit_level"])
        if ext_active:
            level = max(level, cfg["ext_level"])
        if emergency[c] or fault[c]:
            level = LEVEL_MAX
        return level

    def outputs(self):
        return {
            "throttle": [self.level[n // CORES_PER_CLUSTER] for n in range(NUM_CORES)],
            "stretch": list(self.stretch),
        }

    def step(self, cfg, cycle, slot_index, slot_start, emergency, warning, critical, ext_active,
             fault):
        for c in range(NUM_CLUSTERS):
            request = self.request(cfg, c, emergency, warning, critical, ext_active, fault)
            level = self.level[c]
            if request >= level:
                self.visits[c] = 0
                self.next_step[c] = None
                if request > level:
                    self.level[c] = request
            elif slot_start and slot_index == c:
                self.visits[c] += 1
                if self.visits[c] == 1:
                    self.next_step[c] = cfg["hold"] + 1
                if self.visits[c] == self.next_step[c]:
                    self.level[c] = level - 1
                    self.next_step[c] += max(cfg["dwell"], 1)
                    self.steps.append((cycle, c, level))
                    if level == LEVEL_MAX:
                        self.stretch[c] = 0
            if emergency[c]:
                self.stretch[c] = 1


# ============================================================================
# Thermal unit
# ============================================================================
def filter_step(difference, shift):
    """Step of y toward the sample, rounded away from zero so that y never stalls short."""
    if difference > 0:
        return -(-difference >> shift)
    return difference >> shift


class Sensor:
    def __init__(self):
        self.y = 0
        self.primed = 0
        self.hot = 0
        self.critical = 0
        self.count = 0
        self.latch = 0

    @property
    def temperature(self):
        return (self.y + 64) >> FRACTION_BITS if self.primed else 0


class ThermalModel:
    def __init__(self):
        self.sensors = [Sensor() for _ in range(NUM_SENSORS)]
        self.sample = None
        self.cycle = 0
        self.clear_pending = [0] * NUM_SENSORS
        self.ext_active = 0
        self.ext_out = 0
        self.hot_rise = 0
        self.crit_rise = 0
        self.invalid_rise = 0

    def critical(self):
        return [int(s.critical or s.latch) for s in self.sensors]

    def outputs(self):
        return {
            "temperature": [s.temperature for s in self.sensors],
            "hot": [s.hot for s in self.sensors],
            "critical": self.critical(),
            "invalid": [s.latch for s in self.sensors],
            "ext_active": self.ext_active,
            "ext_out": self.ext_out,
            "hot_rise": self.hot_rise,
            "crit_rise": self.crit_rise,
            "invalid_rise": self.invalid_rise,
        }

    def step(self, cfg, code, valid, ext_in, clear, emergency, limit_exceeded, dvfs_fault):
        hot_before = [s.hot for s in self.sensors]
        critical_before = self.critical()
        invalid_before = [s.latch for s in self.sensors]

        select = cfg["ext_out_select"]
        self.ext_out = int(bool((select & 1 and any(critical_before))
                                or (select >> 1 & 1 and emergency)
                                or (select >> 2 & 1 and limit_exceeded)
                                or (select >> 3 & 1 and dvfs_fault)))
        self.ext_active = int(ext_in and cfg["ext_in_enable"])

        updated = None
        if self.sample is not None:
            index, sample_code, sample_valid = self.sample
            updated = index
            sensor = self.sensors[index]
            ok = sample_valid and sample_code not in (0, THERMAL_MAX)
            if ok:
                target = sample_code << FRACTION_BITS
                if sensor.primed:
                    sensor.y += filter_step(target - sensor.y, cfg["filter_shift"])
                else:
                    sensor.y = target
                    sensor.primed = 1
            if sensor.primed:
                t = sensor.temperature
                if t >= cfg["hot_set"]:
                    sensor.hot = 1
                elif t <= cfg["hot_clear"]:
                    sensor.hot = 0
                if t >= cfg["crit_set"]:
                    sensor.critical = 1
                elif t <= cfg["crit_clear"]:
                    sensor.critical = 0
            if self.clear_pending[index] or clear[index]:
                sensor.count = 0
                sensor.latch = 0
            elif ok:
                sensor.count = 0
            elif not sensor.latch:
                sensor.count += 1
                if sensor.count >= max(cfg["invalid_limit"], 1):
                    sensor.latch = 1

        for s in range(NUM_SENSORS):
            self.clear_pending[s] = int((self.clear_pending[s] or clear[s]) and s != updated)

        self.hot_rise = int(any(s.hot and not b for s, b in zip(self.sensors, hot_before)))
        self.crit_rise = int(any(a and not b for a, b in zip(self.critical(), critical_before)))
        self.invalid_rise = int(any(s.latch and not b
                                    for s, b in zip(self.sensors, invalid_before)))

        index = self.cycle % NUM_SENSORS
        self.sample = (index, code[index], valid[index])
        self.cycle += 1
