"""Self-test runner of the models"""

import time
import traceback

from .known import known_issues


def run_all(namespace, title):
    """Run every test_ function of a module, and count a listed known issue apart."""
    tests = [(name, func) for name, func in namespace.items() if name.startswith("test_") and callable(func)]
    issues = known_issues()
    passed = failed = 0
    known = []
    for name, func in tests:
        print(f"{title}: running {name}", flush=True)
        started = time.time()
        try:
            func()
        except Exception:
            traceback.print_exc(limit=2)
            if name in issues:
                known.append(name)
                print(f"{title}: KNOWN {name} ({issues[name]})", flush=True)
            else:
                failed += 1
                print(f"{title}: FAIL {name}", flush=True)
        else:
            passed += 1
            print(f"{title}: ok {name}, {time.time() - started:.1f} s", flush=True)
            if name in issues:
                print(f"{title}: {name} passed although listed in dv/known_issues.txt", flush=True)
    if known:
        print(f"{len(known)} known issues failed as listed in dv/known_issues.txt: {', '.join(known)}")
    print(f"{passed} passed, {failed} failed", flush=True)
    return failed
