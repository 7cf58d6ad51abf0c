import numpy as np

CORE_HZ = 384.0e6
CORE_PERIOD_PS = 1.0e12 / CORE_HZ
UNIT = 2.0**-32  # addend and loop output, ns per core cycle
LARGEST_INPUT_NS = (2**31 - 1) / 2**16
LARGEST_ADDEND = 2**36 - 1
INTEGRATOR_LIMIT = 2.0**47 / 2**16  # in addend units
NEAR_SECONDS = (-8, 7)  # seconds apart of a near offset
LOG_MIN = 10  # octave of the Sync interval in ns, shorter ones count as this
LOG_MAX = 35  # octave taken when no interval is known
LARGEST_GAIN = 2.0**32 - 1


class ServoParams:
    """Register settings of one servo."""

    def __init__(self, kp, ki, step_threshold_ns, combine_window_us, holdover_us, nominal):
        self.kp = float(kp)  # addend units per ns of offset, times 2^k
        self.ki = float(ki)  # integrator change per update, addend units per ns, times 2^k
        self.step_threshold_ns = float(step_threshold_ns)
        self.combine_window_ps = float(combine_window_us) * 1.0e6
        self.holdover_ps = float(holdover_us) * 1.0e6
        self.nominal = float(nominal)  # addend units


class Sample:
    def __init__(self, in_ps, port, seq, given, seconds_apart=0):
        self.in_ps = in_ps
        self.port = port
        self.seq = seq
        self.given = given  # offset in 2^-16 ns, an exact integer
        self.offset_ns = given / 65536.0
        self.far = not NEAR_SECONDS[0] <= seconds_apart <= NEAR_SECONDS[1]


class Window:
    def __init__(self, first):
        self.members = [first]
        self.open_ps = first.in_ps
        self.close_ps = None

    def ports(self):
        return {m.port for m in self.members}


def windows(samples, params, slave_ports):
    """Groups the samples by the combination window rules.

    A sample opens a window when none is open, joins it with the window's sequenceId from a port
    not yet in it, and closes it when it cannot join. A window also closes COMBINE_WINDOW after
    it opened, or when every slave port has joined.
    """
    done = []
    current = None
    for s in sorted(samples, key=lambda item: item.in_ps):
        if current is not None and s.in_ps >= current.open_ps + params.combine_window_ps:
            current.close_ps = current.open_ps + params.combine_window_ps
            done.append(current)
            current = None
        if current is not None:
            if s.seq == current.members[0].seq and s.port not in current.ports():
                current.members.append(s)
            else:
                current.close_ps = s.in_ps
                done.append(current)
                current = None
        if current is None:
            current = Window(s)
        if current.ports() >= set(slave_ports):
            current.close_ps = s.in_ps
            done.append(current)
            current = None
    if current is not None:
        current.close_ps = current.open_ps + params.combine_window_ps
        done.append(current)
    return done


def octave(interval_ns):
    """k of a Sync interval in ns, or None when none is known."""
    if interval_ns is None:
        return LOG_MAX
    whole = int(interval_ns)
    return min(max(whole.bit_length() - 1, LOG_MIN), LOG_MAX)


def proportional_ns(k):
    """Residence ns after an update at which its proportional term ends."""
    return 2.0 ** (k + 1)


def combined(window):
    """The offset a window gives the loop, in ns, and the far path it steps by, if any."""
    far = [m for m in window.members if m.far]
    if far:
        return far[0].offset_ns, far[0]
    weight = {1: 1.0, 2: 0.5, 3: 21845.0 / 65536.0}[len(window.members)]
    return sum(m.offset_ns for m in window.members) * weight, None


class ServoModel:
    """The PI loop of the servo in double precision, without its rounding."""

    def __init__(self, params):
        self.params = params
        self.integral = 0.0  # addend units
        self.addend = params.nominal
        self.kept = params.nominal  # frequency kept for holdover
        self.after_step = False  # the last update stepped

    def clamp(self, value):
        return min(max(value, 0.0), float(LARGEST_ADDEND))

    def update(self, offset_ns, far, k=LOG_MAX):
        """One window with a Sync interval of octave k: returns (addend, step in ns).

        A far step is returned as 0.0 here. Its size, seconds apart, is beyond the
        resolution of a double at that scale, so the caller takes it from the sample as an
        exact integer.
        """
        p = self.params
        magnitude = abs(offset_ns)
        sign = -1.0 if offset_ns < 0 else 1.0
        loop_input = min(magnitude, LARGEST_INPUT_NS)
        scale = 2.0**-k
        if far:
            self.addend = self.clamp(p.nominal - self.integral)
            self.kept = self.addend
            self.after_step = True
            return self.addend, 0.0
        if magnitude > p.step_threshold_ns:
            # a step after a step takes the drift of one interval into the integrator
            if self.after_step:
                self.integral += sign * LARGEST_GAIN * scale * loop_input
                self.integral = min(max(self.integral, -INTEGRATOR_LIMIT), INTEGRATOR_LIMIT)
            self.addend = self.clamp(p.nominal - self.integral)
            self.kept = self.addend
            self.after_step = True
            return self.addend, -offset_ns
        self.after_step = False
        self.integral += sign * p.ki * scale * loop_input
        self.integral = min(max(self.integral, -INTEGRATOR_LIMIT), INTEGRATOR_LIMIT)
        self.addend = self.clamp(p.nominal - (sign * p.kp * scale * loop_input + self.integral))
        self.kept = self.clamp(p.nominal - self.integral)
        return self.addend, 0.0

    def holdover(self):
        self.addend = self.kept
        self.after_step = False
        return self.addend

    def end_proportional(self):
        self.addend = self.kept
        return self.addend


def gained_ns(addend, cycles):
    """Time of day gained over a number of core cycles at one addend."""
    return np.asarray(cycles, dtype=np.float64) * addend * UNIT
