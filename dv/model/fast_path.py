# ============================================================================
# fast_path.py : margin aggregator, droop sequencer and thermal model
# ============================================================================

NUM_CORES             = 32
NUM_CLUSTERS          = 8
CORES_PER_CLUSTER     = 4
NUM_SENSORS           = 8
MARGIN_RESET          = 63
THERMAL_FRACTION      = 7
THERMAL_INVALID_CODES = (0, 1023)
EMERGENCY_LEVEL       = 7
STUCK_LEVEL           = 7
LEVEL_MAX             = 7

EXT_OUT_CRIT  = 0
EXT_OUT_EMERG = 1
EXT_OUT_LIMIT = 2
EXT_OUT_FAULT = 3


def fast_path_settings():
    """Fast-path settings at their reset values, by package field name."""
    return {
        "warn_threshold": [0] * NUM_CLUSTERS,
        "emerg_threshold": [0] * NUM_CLUSTERS,
        "debounce": 4,
        "warn_level": 0,
        "crit_level": 0,
        "ext_level": 0,
        "hold": 64,
        "dwell": 32,
        "slot_len": 8,
        "filter_shift": 3,
        "hot_set": 1022,
        "hot_clear": 1022,
        "crit_set": 1022,
        "crit_clear": 1022,
        "invalid_limit": 4,
        "ext_in_enable": 0,
        "ext_out_select": 0,
    }


class SlotTimer:
    """Release slots: slot 0 starts in the first cycle out of reset."""

    def __init__(self):
        self.index = 0
        self.spent = 0
        self.start = True

    def step(self, slot_len):
        """Advance from this cycle to the next one, using the length seen in this cycle."""
        length = max(slot_len, 1)
        if self.spent + 1 >= length:
            self.index = (self.index + 1) % NUM_CLUSTERS
            self.spent = 0
            self.start = True
        else:
            self.spent += 1
            self.start = False


class Sensor:
    def __init__(self):
        self.seen_valid = False
        self.y = 0
        self.temperature = 0
        self.hot = 0
        self.critical_state = 0
        self.invalid_count = 0
        self.invalid_latch = 0

    @property
    def critical(self):
        return self.critical_state | self.invalid_latch


class FastPathModel:
    """Cycle model of the fast path as seen at the top-level ports.

    `step(inputs)` takes what is present on the ports and in the settings in
    one cycle and moves every register to its value in the next cycle. The
    outputs of a cycle are read before stepping it.
    """

    def __init__(self):
        self.settings = fast_path_settings()
        self.reset()

    def reset(self):
        self.minimum_register = [MARGIN_RESET] * NUM_CLUSTERS
        self.warning_register = [0] * NUM_CLUSTERS
        self.emergency_register = [0] * NUM_CLUSTERS
        self.warning = [0] * NUM_CLUSTERS
        self.debounce_count = [0] * NUM_CLUSTERS
        self.level = [0] * NUM_CLUSTERS
        self.stretch = [0] * NUM_CLUSTERS
        self.restart_pending = [True] * NUM_CLUSTERS
        self.visits = [0] * NUM_CLUSTERS
        self.hold_latched = [0] * NUM_CLUSTERS
        self.next_step_visit = [None] * NUM_CLUSTERS
        self.slots = SlotTimer()
        self.sensors = [Sensor() for _ in range(NUM_SENSORS)]
        self.sample_stage = None
        self.time = 0
        self.ext_sync = [0, 0]
        self.ext_active = 0
        self.ext_out = 0
        self.event_start = [None] * NUM_CLUSTERS
        self.event_min = [MARGIN_RESET] * NUM_CLUSTERS
        self.clear_pending = [False] * NUM_SENSORS
        self.last_event = [(0, 0)] * NUM_CLUSTERS
        self.events = []
        self.steps = []

    # ========================================================================
    # Combinational views of the current cycle
    # ========================================================================
    def cluster_minimum(self):
        return list(self.minimum_register)

    def emergency(self):
        return list(self.emergency_register)

    def raw_warning(self):
        return list(self.warning_register)

    def event_end(self):
        """Droop event end of every cluster in this cycle."""
        raw = self.raw_warning()
        emergency = self.emergency()
        return [int(self.event_start[cluster] is not None and not raw[cluster]
                    and not emergency[cluster] and not self.warning[cluster])
                for cluster in range(NUM_CLUSTERS)]

    def event_start_now(self):
        """Droop event start of every cluster in this cycle."""
        raw = self.raw_warning()
        emergency = self.emergency()
        return [int(self.event_start[cluster] is None and bool(raw[cluster] or emergency[cluster]))
                for cluster in range(NUM_CLUSTERS)]

    def critical(self):
        return [sensor.critical for sensor in self.sensors]

    def hot(self):
        return [sensor.hot for sensor in self.sensors]

    def throttle_codes(self):
        return [self.level[core // CORES_PER_CLUSTER] for core in range(NUM_CORES)]

    def requests(self, emergency, fault):
        cfg = self.settings
        critical = self.critical()
        result = []
        for cluster in range(NUM_CLUSTERS):
            level = 0
            if emergency[cluster]:
                level = EMERGENCY_LEVEL
            if self.warning[cluster]:
                level = max(level, cfg["warn_level"])
            if critical[cluster]:
                level = max(level, cfg["crit_level"])
            if self.ext_active:
                level = max(level, cfg["ext_level"])
            if fault[cluster]:
                level = max(level, STUCK_LEVEL)
            result.append(level)
        return result

    # ========================================================================
    # One cycle
    # ========================================================================
    def step(self, margin, thermal_code, thermal_valid, ext_pin, fault=None,
             limit_exceeded=0, dvfs_fault=0, sensor_clear=0):
        """Advance one cycle.

        margin, thermal_code, thermal_valid and ext_pin are the port values of
        this cycle, fault the DVFS stuck flags, limit_exceeded and dvfs_fault
        the other sources of the external output, sensor_clear the clear
        pulses of this cycle. A limit_exceeded of None leaves ext_out None
        when no other selected source is high.
        """
        cfg = self.settings
        fault = fault or [0] * NUM_CLUSTERS
        emergency = self.emergency()
        raw = self.raw_warning()
        request = self.requests(emergency, fault)
        critical_now = self.critical()
        slot_index, slot_start = self.slots.index, self.slots.start

        # Debounce
        reload = max(cfg["debounce"], 1) - 1
        warning_next = list(self.warning)
        for cluster in range(NUM_CLUSTERS):
            if raw[cluster] == self.warning[cluster]:
                self.debounce_count[cluster] = reload
            elif self.debounce_count[cluster] == 0:
                warning_next[cluster] = raw[cluster]
                self.debounce_count[cluster] = reload
            else:
                self.debounce_count[cluster] -= 1

        # Levels and release
        level_next = list(self.level)
        stretch_next = list(self.stretch)
        for cluster in range(NUM_CLUSTERS):
            level = self.level[cluster]
            if request[cluster] >= level:
                self.restart_pending[cluster] = False
                self.visits[cluster] = 0
                self.next_step_visit[cluster] = None
                if request[cluster] > level:
                    level_next[cluster] = request[cluster]
            elif slot_start and slot_index == cluster:
                self.visits[cluster] += 1
                visit = self.visits[cluster]
                if visit == 1:
                    self.next_step_visit[cluster] = cfg["hold"] + 1
                if visit == self.next_step_visit[cluster] and level > 0:
                    level_next[cluster] = level - 1
                    self.next_step_visit[cluster] = visit + max(cfg["dwell"], 1)
                    self.steps.append((self.time, cluster, level, level - 1))
            if emergency[cluster]:
                stretch_next[cluster] = 1
            elif level == LEVEL_MAX and level_next[cluster] == LEVEL_MAX - 1:
                stretch_next[cluster] = 0

        # Thermal engine
        for sensor_index in range(NUM_SENSORS):
            if sensor_clear >> sensor_index & 1:
                self.clear_pending[sensor_index] = True
        self._thermal_update()
        sensor = self.time % NUM_SENSORS
        self.sample_stage = (sensor, thermal_code[sensor], thermal_valid[sensor])

        # Droop events
        minimum = self.cluster_minimum()
        for cluster in range(NUM_CLUSTERS):
            if self.event_start[cluster] is None:
                if raw[cluster] or emergency[cluster]:
                    self.event_start[cluster] = (self.time >> 3) & ((1 << 23) - 1)
                    self.event_min[cluster] = minimum[cluster]
                    self.last_event[cluster] = (self.event_start[cluster], self.event_min[cluster])
            elif raw[cluster] or emergency[cluster] or self.warning[cluster]:
                self.event_min[cluster] = min(self.event_min[cluster], minimum[cluster])
                self.last_event[cluster] = (self.event_start[cluster], self.event_min[cluster])
            else:
                self.events.append((self.time, cluster, self.event_start[cluster], self.event_min[cluster]))
                self.event_start[cluster] = None

        # External pins
        select = cfg["ext_out_select"]
        others = ((select >> EXT_OUT_CRIT & 1 and any(critical_now))
                  or (select >> EXT_OUT_EMERG & 1 and any(emergency))
                  or (select >> EXT_OUT_FAULT & 1 and dvfs_fault))
        limit = select >> EXT_OUT_LIMIT & 1 and limit_exceeded
        if others:
            self.ext_out = 1
        elif limit is None:
            self.ext_out = None
        else:
            self.ext_out = int(bool(limit))
        self.ext_active = self.ext_sync[1] & cfg["ext_in_enable"]
        self.ext_sync = [ext_pin, self.ext_sync[0]]

        # Registers
        self.minimum_register = [min(margin[base:base + CORES_PER_CLUSTER])
                                 for base in range(0, NUM_CORES, CORES_PER_CLUSTER)]
        self.emergency_register = [int(low <= limit) for low, limit
                                   in zip(self.minimum_register, cfg["emerg_threshold"])]
        self.warning_register = [int(low <= limit) for low, limit
                                 in zip(self.minimum_register, cfg["warn_threshold"])]
        self.warning = warning_next
        self.level = level_next
        self.stretch = stretch_next
        self.slots.step(cfg["slot_len"])
        self.time += 1

    def _thermal_update(self):
        """Update of the sensor sampled in the previous cycle."""
        if self.sample_stage is None:
            return
        cfg = self.settings
        sensor_index, code, valid = self.sample_stage
        sensor = self.sensors[sensor_index]
        is_valid = bool(valid) and code not in THERMAL_INVALID_CODES

        # Filter and thresholds
        if is_valid:
            target = code << THERMAL_FRACTION
            if not sensor.seen_valid:
                sensor.y = target
                sensor.seen_valid = True
            else:
                # Rising steps round up so a steady code is reached from below
                difference = target - sensor.y
                if difference > 0:
                    sensor.y += -((-difference) >> cfg["filter_shift"])
                else:
                    sensor.y += difference >> cfg["filter_shift"]
        if sensor.seen_valid:
            sensor.temperature = (sensor.y + 64) >> THERMAL_FRACTION
            if sensor.temperature >= cfg["hot_set"]:
                sensor.hot = 1
            elif sensor.temperature <= cfg["hot_clear"]:
                sensor.hot = 0
            if sensor.temperature >= cfg["crit_set"]:
                sensor.critical_state = 1
            elif sensor.temperature <= cfg["crit_clear"]:
                sensor.critical_state = 0

        # Invalid count and latch
        if self.clear_pending[sensor_index]:
            self.clear_pending[sensor_index] = False
            sensor.invalid_latch = 0
            sensor.invalid_count = 0
        elif is_valid:
            sensor.invalid_count = 0
        elif not sensor.invalid_latch:
            sensor.invalid_count += 1
            if sensor.invalid_count >= max(cfg["invalid_limit"], 1):
                sensor.invalid_latch = 1
