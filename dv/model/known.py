"""Known issues of the test suites"""

import os

PATH = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "known_issues.txt")


def known_issues():
    """Every test listed in dv/known_issues.txt, as name -> reason."""
    issues = {}
    if os.path.exists(PATH):
        with open(PATH) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(":")
                    issues[name.strip()] = reason.strip()
    return issues
